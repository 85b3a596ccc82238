// Top level of the reference model: cycle level, sample level, scheduler and commit

#include <cstdio>
#include <cstdlib>
#include <iterator>
#include <sstream>

#include "bg_model_impl.h"

using namespace bgm;

const int BgModel::kCommitOpenCycles = 96;

namespace {
constexpr unsigned kFeDelayQ4 = 880;
constexpr size_t kKeep250 = 1024;
constexpr size_t kKeepTs = 4096;
// Depth of the scheduler's tick history
constexpr uint32_t kTickHistory = 128;
// each channel takes at most one event per tick, so held events go out one per sample
constexpr unsigned kMaxEventsPerTick = 1;
constexpr unsigned kWindowLate = 4;  // beats of the 250 kHz stream
constexpr unsigned kCatchUp = 128;   // samples

inline bool due32(uint64_t x, uint64_t d) { return uint32_t(x - d) < 0x80000000u; }
inline int32_t late32(uint64_t x, uint64_t d) { return int32_t(uint32_t(x - d)); }
inline uint64_t g_int(unsigned __int128 g) { return uint64_t(g >> 32); }
inline uint32_t g_frac(unsigned __int128 g) { return uint32_t(g); }
const unsigned __int128 kMask96 = (((unsigned __int128)1) << 96) - 1;

std::string hex(uint64_t v) {
  char b[32];
  snprintf(b, sizeof b, "0x%llx", (unsigned long long)v);
  return b;
}
}  // namespace

// ------------------------------------------------------------------------------------------------
// Reset

void BgModel::Impl::reset() {
  tb.reset();
  ctrl = 0;
  div = 320;
  adc_lat = 0;
  fe_ctrl = 10;
  start_lead = 2000;
  sample_hi_latch = 0;
  lost_count = adc_err_count = late_count = 0;
  xrate_ctrl = 0;
  pps_skip_count = 0;
  strobes = 0;
  outstanding.clear();
  samples_pushed = 0;
  irq_status = irq_enable = 0;
  lock_event = lock_mask = slip_event = slip_mask = commit_err = lock_state = 0;
  ring_base_lo = ring_base_hi = ring_ctrl = ring_wr = ring_rd = ring_thresh = 0;
  ring_size = 1;
  ring_full_drop = ring_ovf_drop = ring_err_drop = 0;
  ring_stopped = false;
  acq_ctrl = acq_gri = acq_gri_frac = acq_folds = acq_code_m = acq_code_s = 0;
  handoff_lead = 2200;
  for (auto& t : acq_tap) t = 0;
  acq_pulses = 0;
  acq.reset();
  acq_newest = 0;
  acq_any_beat = false;
  handoff_status = 0;
  ho = Handoff();
  acq_aborted = false;
  acq_launch_cycle = acq_launch_pushed = 0;
  acq_launch_edge = 0;
  acq_beats.clear();
  acq_ctrl_edge = ~0ull;
  shadow_written = 0;
  notch.reset();
  notch_pub = BgNotchDly();
  notch_stat.clear();
  notch_reports.clear();
  notch_sets.clear();
  notch_sets.push_back({false, 0, 0, BgNotchDly()});
  notch_set_pushed = false;
  dc_changes.clear();
  dc_changes.push_back({0, 10});
  notch_ctrl = 0;
  notch_link = false;
  notch_pushed = false;
  null_cfg = BgNullCfg();
  null_if->reset(null_cfg);
  null_events.clear();
  catch_up = false;
  caught_up_n = 0;
  catch_up_lost.clear();
  null_beat_seen = false;
  null_beat_m = 0;
  null_stat = BgNullStat();
  null_status = null_last = 0;
  null_sat_count = null_skip_count = null_fallback_count = null_pub_count = 0;
  null_snap_valid = false;
  null_snap = BgNullStat();
  for (auto& w : weight_status) w = WeightStatus();
  track.set_den_e(null_cfg.den_e);
  for (auto& l : notch_cfg)
    for (auto& c : l) c = 0;
  ppm_ctrl = 0;
  for (auto& o : ppm_offset) o = 0;
  for (auto& l : ecd_w)
    for (auto& w : l) w = 0;
  for (unsigned s = 0; s < kSlots; s++) {
    slot[s].pending = false;
    slot[s].enabled = false;
    slot[s].st_valid = false;
    Sched& sc = sched[s];
    sc.state = Main::kDisabled;
    sc.p = 0;
    sc.seq = sc.start_seq = 0;
    sc.st_valid = false;
    sc.adv_recent = false;
    sc.pend_clear_cycle = 0;
    sc.pend_clear_pushed = 0;
    sc.pend_exact = false;
    sc.int_armed = false;
    sc.p_i = 0;
  }
  strobe_next = false;
  div_count = 0;
  prev_in = BgCycleIn();
  ticks.clear();
  for (auto& f : fe) f.reset();
  m_count = 0;
  s250.clear();
  s250_base = 0;
  ts_hist.clear();
  ts_base = 0;
  ideal_time = BgTime();
  track.reset();
  ecd.reset();
  xrate.reset();
  xr_pending.clear();
  xr_amp_old.clear();
  job_issue_n.clear();
  dropped_before = false;
  last_record_cycle = last_record_pushed = 0;
  commit_busy_until = 0;
  commit_busy_exact = false;
  irq_ambig = cerr_ambig = 0;
  ambig_until = 0;
  old_values.clear();
  // records still in the block at reset are abandoned with it
  records.clear();
  pulse_records.clear();
  drops_noted = 0;
  tb_events.clear();
  all_events.clear();
  rec_prod_cycle.clear();
  for (unsigned s = 0; s < kSlots; s++) slot_last_prod[s] = slot_last_match[s] = 0;
}

// ------------------------------------------------------------------------------------------------
// Cycle level

uint64_t BgModel::Impl::last_tick_n(uint64_t upto_cycle) const {
  for (auto it = ticks.rbegin(); it != ticks.rend(); ++it)
    if (it->cycle <= upto_cycle) return it->n;
  return 0;
}

BgCycleOut BgModel::cycle(const BgCycleIn& in) {
  Impl& m = *impl_;
  m.cycle_mode = true;
  const uint64_t x = m.tb.cycle_count();
  if (x > 0) m.handoff_settle(x - 1);
  if (x > 0) m.null_run(x - 1);

  if (x > 0) {
    // pairing in cycle x - 1
    const uint64_t c = x - 1;
    const BgCycleIn& v = m.prev_in;
    bool have = false, frame = false, inserted = false;
    int16_t a = 0, b = 0, e = 0;
    BgTime ts;
    if (v.adc_valid) {
      if (!m.outstanding.empty()) {
        have = true;
        a = v.adc_a;
        b = v.adc_b;
        e = v.adc_e;
        ts = m.outstanding.front().ts;
        m.outstanding.pop_front();
      } else {
        frame = true;
      }
    } else if (!m.outstanding.empty() && c - m.outstanding.front().cycle >= m.adc_lat) {
      have = true;
      inserted = true;
      frame = true;
      ts = m.outstanding.front().ts;
      m.outstanding.pop_front();
    }
    if (frame) {
      m.remember(0x02C, 16, 1);
      m.remember(0x200, 16, 1);
      m.adc_err_count = sat_inc32(m.adc_err_count);
      m.irq_status |= kIrqAdcFrame;
    }
    if (have) {
      m.ticks.push_back({m.samples_pushed, c + 2});
      if (m.ticks.size() > 64) m.ticks.pop_front();
      m.sample(a, b, e, ts, inserted);
    }

    // divider at the end of cycle x - 1, running on while ADC_EN is clear
    m.strobe_next = (m.ctrl & 1) && m.div_count == 0;
    if (m.div_count != 0)
      m.div_count = m.div_count - 1;
    else if (m.ctrl & 1)
      m.div_count = (m.div - 1) & 1023;
  }

  BgCycleOut out = m.tb.cycle();
  if (out.pps_skip) {
    // the host counts the time base's skip pulse a few cycles later
    m.remember(0x160, 8, 1);
    m.remember(0x200, 8, 1);
    m.pps_skip_count = sat_inc32(m.pps_skip_count);
    m.irq_status |= kIrqPpsSkip;
  }
  out.adc_sample = x > 0 && m.strobe_next;
  if (out.adc_sample) {
    m.outstanding.push_back({m.strobes, x, out.now});
    m.strobes++;
  }
  if (x == 0) m.strobe_next = false;
  m.prev_in = in;
  out.irq = (m.irq_status_view() & m.irq_enable) != 0;
  return out;
}

bool BgModel::strobe_due() const {
  const Impl& m = *impl_;
  return m.tb.cycle_count() > 0 && (m.ctrl & 1) && m.div_count == 0;
}

const BgTbase& BgModel::tbase() const { return impl_->tb; }
uint64_t BgModel::cycle_count() const { return impl_->tb.cycle_count(); }

// ------------------------------------------------------------------------------------------------
// Sample level

void BgModel::push_sample(int16_t a, int16_t b, const BgTime& ts, bool inserted) {
  impl_->sample(a, b, 0, ts, inserted);
}

void BgModel::push_sample(int16_t a, int16_t b, int16_t e, const BgTime& ts, bool inserted) {
  impl_->sample(a, b, e, ts, inserted);
}

void BgModel::adc_sample(int16_t a, int16_t b, int16_t e) {
  Impl& m = *impl_;
  BgTime ts = m.ideal_time;
  ts.frac &= 0xFFFF0000u;
  m.strobes++;
  m.sample(a, b, e, ts, false);
  uint64_t inc = m.tb.inc();
  m.ideal_time = BgTbase::add(m.ideal_time, (__int128)inc * m.div);
}

void BgModel::Impl::sample(int16_t a, int16_t b, int16_t e, const BgTime& ts, bool inserted) {
  (void)inserted;
  const uint64_t n = samples_pushed++;
  if (!cycle_mode && strobes < samples_pushed) strobes = samples_pushed;
  ts_hist.push_back(ts);
  if (ts_hist.size() > kKeepTs) {
    ts_hist.pop_front();
    ts_base++;
  }

  // front end, with the notch bank between DC removal and the mixer; the E chain is the loops' chain
  const int chans = cfg.e_en ? 3 : 2;
  int16_t x[3] = {a, b, cfg.e_en ? e : int16_t(0)}, v[3] = {0, 0, 0};
  for (int l = 0; l < chans; l++) {
    fe[l].set_dc_shift(fe_ctrl & 15);
    v[l] = fe[l].dc_remove(x[l]);
  }
  if (cfg.notch_en) {
    for (int l = 0; l < 3; l++) notch_in[l] = v[l];
    notch_run(false);
    for (int l = 0; l < chans; l++) v[l] = notch_out[l];
  }
  notch_advance();
  BgCplx16 o[3], o62[3];
  bool out = false, h62 = false;
  for (int l = 0; l < chans; l++) out = fe[l].mix_decimate(n, v[l], &o[l], &h62, &o62[l]);
  if (h62) {
    // acquisition beat k = n / 16
    acq_newest = n >> 4;
    acq_any_beat = true;
    const uint64_t edge = cycle_mode && !ticks.empty() ? acq_beat_edge(ticks.back().cycle) : 0;
    acq_beats.push_back({acq_newest, edge, {o62[0], o62[1], o62[2]}});
    if (acq_beats.size() > 4) acq_beats.pop_front();
    const uint32_t before = acq_status_word();
    if (acq.beat(acq_newest, o62[0], o62[1], o62[2])) {
      acq_prelaunch_status = before;
      acq_launch_cycle = now_cycle();
      acq_launch_pushed = samples_pushed;
      acq_launch_edge = edge + 4;
    }
  }
  if (acq.pass_pending()) {
    // a pass ends within the specification's 1.1 million cycles; past that the model closes it
    const uint64_t bound = 1200000;
    if (cycle_mode ? now_cycle() > acq_launch_cycle + bound
                   : samples_pushed > acq_launch_pushed + bound / (div ? div : 320))
      acq_finish();
  }
  if (out) {
    s250.push_back({{o[0], o[1], o[2]}});
    if (cfg.e_en) {
      NullEvent e{};
      e.cycle = cycle_mode && !ticks.empty() ? ticks.back().cycle + 77 + (cfg.notch_en ? 18 : 0) : 0;
      e.beat = true;
      e.m = m_count;
      for (int l = 0; l < 3; l++) e.x[l] = o[l];
      null_push(e);
    }
    m_count++;
    if (s250.size() > kKeep250) {
      s250.pop_front();
      s250_base++;
    }
  }

  run_events(n);
}

// First sample of interval p_i of a slot, and the lateness of its main channel's due event
uint64_t BgModel::Impl::interval_first(unsigned s) const {
  const SlotWords& w = slot[s].active;
  unsigned __int128 t0 = sched[s].g + ((unsigned __int128)(uint64_t(sched[s].p_i) * w.spacing()) << 32) -
                         ((unsigned __int128)w.track_pt() << 32);
  return uint64_t(t0 >> 32);
}

// Caught up after a pause: no armed interval, due token or due advance more than CATCH_UP samples
// past its due index, and no window later than WINDOW_LATE (scheduler section)
bool BgModel::Impl::caught_up(uint64_t n) const {
  for (unsigned s = 0; s < cfg.num_slots && s < kSlots; s++) {
    const Sched& sc = sched[s];
    const SlotWords& w = slot[s].active;
    if (sc.int_armed && late32(n, interval_first(s) - 384) > int32_t(kCatchUp)) return false;
    switch (sc.state) {
      case Main::kToken:
        if (late32(n, g_int(sc.g)) > int32_t(kCatchUp)) return false;
        break;
      case Main::kWindow:
        if (m_count && late32(m_count - 1, window_due(s)) > int32_t(kWindowLate)) return false;
        break;
      case Main::kAdvance:
        if (!sc.int_armed && late32(n, g_int(sc.g) + w.gri_int() - 768) > int32_t(kCatchUp)) return false;
        break;
      default: break;
    }
  }
  return true;
}

uint64_t BgModel::Impl::window_due(unsigned s) const {
  const Sched& sc = sched[s];
  const SlotWords& w = slot[s].active;
  return bg_window_place(g_int(sc.g), g_frac(sc.g), sc.p, w.spacing(), w.track_pt(), kFeDelayQ4).m0 + 78;
}

void BgModel::Impl::run_events(uint64_t n) {
  if (!(ctrl & 2)) {
    catch_up = true;
    return;
  }
  if (catch_up && caught_up(n)) {
    // the block grants up to a few ticks after the model, so it may have caught up in time for
    // the windows that the model pushed lost just before
    catch_up = false;
    caught_up_n = n;
    for (uint64_t t : catch_up_lost)
      if (t + 4 >= n) {
        warn("window pushed lost within 4 samples of the end of the catch-up after a pause, the block may measure it");
        break;
      }
    catch_up_lost.clear();
  }
  // cross-rate decisions older than the block's possible queue delay are settled
  for (auto it = xr_pending.begin(); it != xr_pending.end();) it = it->n + it->q < n ? xr_pending.erase(it) : it + 1;
  for (auto it = xr_amp_old.begin(); it != xr_amp_old.end();) it = it->n + it->q < n ? xr_amp_old.erase(it) : it + 1;
  for (unsigned s = 0; s < cfg.num_slots && s < kSlots; s++) {
    // interval channel
    for (unsigned k = 0; k < kMaxEventsPerTick && sched[s].int_armed; k++) {
      if (!due32(n, interval_first(s) - 384)) break;
      do_interval(s);
    }
    for (unsigned k = 0; k < kMaxEventsPerTick; k++) {
      Sched& sc = sched[s];
      const SlotWords& w = slot[s].active;
      bool fired = false;
      switch (sc.state) {
        case Main::kDisabled: break;
        case Main::kToken:
          if (due32(n, g_int(sc.g))) {
            do_token(s, n);
            fired = true;
          }
          break;
        case Main::kWindow: {
          if (m_count == 0) break;
          BgWindow win = bg_window_place(g_int(sc.g), g_frac(sc.g), sc.p, w.spacing(), w.track_pt(),
                                         kFeDelayQ4);
          if (due32(m_count - 1, win.m0 + 78)) {
            do_window(s);
            fired = true;
          }
          break;
        }
        case Main::kAdvance: {
          uint64_t d = g_int(sc.g) + w.gri_int() - 768;
          if (due32(n, d)) {
            do_advance(s, n);
            fired = true;
          }
          break;
        }
      }
      if (!fired) break;
    }
  }
}

void BgModel::Impl::do_token(unsigned s, uint64_t n) {
  Sched& sc = sched[s];
  const SlotWords& w = slot[s].active;
  BgCorrRsp r;
  r.res = BgRes::kToken;
  BgJob& j = r.job;
  j.token = true;
  j.slot = s;
  j.seq = sc.seq;
  j.parity = sc.parity;
  j.start = sc.start_flag;
  j.late = sc.late_flag;
  j.g_int = g_int(sc.g);
  j.g_frac = g_frac(sc.g);
  j.npulses = w.npulses();
  uint64_t gi = g_int(sc.g);
  if (uint32_t(n - gi) < kTickHistory && gi >= ts_base && gi < ts_base + ts_hist.size()) {
    j.ts = ts_hist[gi - ts_base];
    // the block looks the token up a few ticks later than the model, which matters only here
    if (uint32_t(n - gi) >= kTickHistory - 16)
      warn("slot " + std::to_string(s) + ": token handled near the end of the tick history, the block may miss it");
  } else {
    j.lost = true;
  }
  sc.untimed = j.lost;
  {
    const unsigned slot_id = s;
    const bool start = j.start;
    xr_event([slot_id, start](BgXrate& x) { x.token(slot_id, start); });
  }
  sc.start_flag = false;
  sc.late_flag = false;
  sc.p = 0;
  sc.state = Main::kWindow;
  if (job_hook) job_hook(r);
  pulse_group_ts[s] = j.ts;
  BgGroup g;
  track.result(r, &g);
}

void BgModel::Impl::do_window(unsigned s) {
  Sched& sc = sched[s];
  const SlotWords& w = slot[s].active;
  const unsigned p = sc.p;
  BgWindow win = bg_window_place(g_int(sc.g), g_frac(sc.g), p, w.spacing(), w.track_pt(), kFeDelayQ4);
  BgCorrRsp r;
  BgJob& j = r.job;
  j.slot = s;
  j.seq = sc.seq;
  j.parity = sc.parity;
  j.pulse = p;
  j.last = p + 1 >= w.npulses();
  j.data = (w.data_mask() >> p) & 1;
  j.code_neg = ((sc.parity ? w.code_b() : w.code_a()) >> p) & 1;
  j.m0 = uint32_t(win.m0);
  j.sub = win.sub;
  j.ntaps = w.ntaps();
  j.g_int = g_int(sc.g);
  j.g_frac = g_frac(sc.g);
  j.npulses = w.npulses();

  // pushed lost: an untimed group, a window taken more than WINDOW_LATE beats after its due index,
  // or any window before every slot has caught up after a pause
  const int32_t late = late32(m_count - 1, win.m0 + 78);
  j.lost = sc.untimed || late > int32_t(kWindowLate);
  if (!j.lost && catch_up) {
    j.lost = true;
    catch_up_lost.push_back(samples_pushed);
  }
  if (!j.lost && late > int32_t(kWindowLate) - 2)
    warn("slot " + std::to_string(s) + ": window taken " + std::to_string(late) +
         " beats after its due index, the block may take it later than WINDOW_LATE");
  if (!j.lost && caught_up_n && samples_pushed < caught_up_n + 16)
    warn("slot " + std::to_string(s) + ": window taken within 16 samples of the end of the catch-up after a pause");

  job_issue_n.push_back(samples_pushed);
  if (p == 0) notch_latch(s, j.m0);

  // cross-rate decision
  BgXrateDecision xd = xrate.decide(s, j.parity, j.seq, j.m0, j.ntaps);
  {
    // an amplitude that the model took recently may reach the block only after this window
    for (const XrAmp& a : xr_amp_old) {
      BgXrate alt = xrate;
      alt.undo(a.old);
      if (alt.decide(s, j.parity, j.seq, j.m0, j.ntaps) != xd) {
        warn("slot " + std::to_string(s) + " seq " + std::to_string(j.seq) + " pulse " + std::to_string(p) +
             ": cross-rate outcome depends on when slot " + std::to_string(a.slot) + "'s amplitude arrives");
        open_marks.push_back({s, j.seq, 32});
        break;
      }
    }
    // a slot that may already differ in the block (its interval or its power) over this window
    // makes this window's outcome open as well, once per pair of slots
    uint32_t open_slots = 0;
    for (const BgModel::OpenMark& o : open_marks) open_slots |= 1u << o.slot;
    for (uint32_t from = xd.overlap & open_slots & ~open_via[s]; from; from &= from - 1) {
      const unsigned y = unsigned(__builtin_ctz(from));
      open_via[s] |= 1u << y;
      warn("slot " + std::to_string(s) + " seq " + std::to_string(j.seq) + " pulse " + std::to_string(p) +
           ": cross-rate outcome depends on slot " + std::to_string(y) + ", whose results are not exact");
      open_marks.push_back({s, j.seq, y});
    }
    XrPending pd{s, j.seq, p, j.parity, j.m0, j.ntaps, samples_pushed, xd, xrate, false, xr_queue_samples(300)};
    xr_pending.push_back(pd);
    if (xr_pending.size() > 4096) xr_pending.pop_front();
  }
  j.blank = xd.blank;
  j.cancel_en = xd.cancel.en;
  j.cancel = xd.cancel;

  // correlator: BLANK, or the window samples m0 .. m0 + 14 + NT with LOST when the oldest is overwritten
  const unsigned nt = j.ntaps;
  uint64_t mlast = m_count - 1;
  int64_t dist = int64_t(int32_t(uint32_t(mlast - win.m0)));
  if (j.lost) {
    // the scheduler's lost window pulse; the correlator returns it as LOST without a pulse of its own
    remember_chain(s);
    r.res = BgRes::kLost;
    lost_count = sat_inc32(lost_count);
    irq_status |= kIrqLostWindow;
  } else if (j.blank) {
    r.res = BgRes::kBlank;
  } else if (dist >= 252 || win.m0 < s250_base) {
    remember_chain(s);
    r.res = BgRes::kLost;
    lost_count = sat_inc32(lost_count);
    irq_status |= kIrqLostWindow;
  } else {
    if (dist >= 240)
      warn("slot " + std::to_string(s) + ": window issued close to the sample ring's reach");
    r.res = BgRes::kOk;
    std::vector<BgCplx16> s0(15 + nt), s1(15 + nt), s2(15 + nt);
    for (unsigned i = 0; i < 15 + nt; i++) {
      const S250& e = s250[win.m0 + i - s250_base];
      s0[i] = e.c[0];
      s1[i] = e.c[1];
      s2[i] = e.c[2];
    }
    if (j.cancel.en) {
      BgXrate::cancel_samples(j.cancel, 0, slot[j.cancel.slot].tmpl, s0.data(), 15 + nt);
      BgXrate::cancel_samples(j.cancel, 1, slot[j.cancel.slot].tmpl, s1.data(), 15 + nt);
      if (cfg.e_en) BgXrate::cancel_samples(j.cancel, 2, slot[j.cancel.slot].tmpl, s2.data(), 15 + nt);
    }
    r.c0 = bg_corr_window(s0.data(), slot[s].tmpl, nt, j.code_neg);
    r.c1 = bg_corr_window(s1.data(), slot[s].tmpl, nt, j.code_neg);
    if (cfg.e_en) r.c2 = bg_corr_window(s2.data(), slot[s].tmpl, nt, j.code_neg);
  }

  if (j.last) {
    sc.state = Main::kAdvance;
  } else {
    sc.p = p + 1;
  }
  if (job_hook) job_hook(r);
  BgGroup g;
  std::vector<BgPpmPulse> ppm;
  bool closed = track.result(r, &g, &ppm);
  if (cfg.ppm_en && (ppm_ctrl & 1)) {
    BgPpmSettings ps;
    ps.en = true;
    ps.noff = (ppm_ctrl >> 1) & 7;
    for (unsigned i = 0; i < 8; i++) ps.offset[i] = int16_t(uint16_t(ppm_offset[i]));
    for (const BgPpmPulse& q : ppm) {
      BgRecord pr = BgPpm::record(q, ps);
      if (pulse_hook) pulse_hook(pr);
      if (ring_ctrl & 1) pulse_records.push_back(pr);
    }
  }
  if (closed) group_done(g);
}

// Acquisition settings as latched by a START
BgAcqCfg BgModel::Impl::acq_cfg() const {
  BgAcqCfg c;
  c.mode = (acq_ctrl >> 8) & 3;
  c.gri = acq_gri & 0xFFFFFF;
  c.gri_frac = acq_gri_frac;
  c.folds = acq_folds & 0x7F;
  c.pulses = acq_pulses & 31;
  c.spacing = acq_pulses >> 16;
  c.code_ma = uint16_t(acq_code_m);
  c.code_mb = uint16_t(acq_code_m >> 16);
  c.code_sa = uint16_t(acq_code_s);
  c.code_sb = uint16_t(acq_code_s >> 16);
  for (int k = 0; k < 16; k++) c.taps[k] = acq_tap[k];
  return c;
}

void BgModel::Impl::acq_finish() {
  if (!acq.pass_pending()) return;
  const bool write = !acq.done();
  acq.finish_pass();
  if (write) irq_status |= kIrqAcqDone;
}

uint32_t BgModel::Impl::acq_status_word() const {
  return (acq.busy() ? 1u : 0u) | (acq.done() ? 2u : 0u) | (acq.err_depth() ? 4u : 0u) | (uint32_t(acq.pass()) << 16);
}

// HANDOFF write: the host's checks and the acquisition unit's answer. In cycle mode the handoff
// claims its slot up to the edge that sets the pending bit (host section, handoff timing); a
// sample-level harness sees it end at once.
int BgModel::Impl::handoff(uint32_t data) {
  const unsigned s = (data >> 24) & 31;
  const uint16_t pass = uint16_t(data);
  const unsigned peak = (data >> 16) & 7;
  const uint64_t p = perf_edge();
  if (cycle_mode && ho.active) {
    if (handoff_open(p))
      warn("HANDOFF performed while the busy handoff may be ending (a commit read of another slot's shadow "
           "delays it): busy assumed");
    handoff_status = (uint32_t(s) << 8) | 2u;
    irq_status |= kIrqHandoffRefused;
    ho.refused_write = p;
    return kOkay;
  }
  const bool host_ok = s < cfg.num_slots && !slot[s].enabled && !slot[s].pending && !pend_exact_now(s) &&
                       ((shadow_written >> s) & 1);
  if (!host_ok) {
    handoff_status = (uint32_t(s) << 8) | 2u;
    irq_status |= kIrqHandoffRefused;
    return kOkay;
  }
  // now: the newest beat the unit took before the request handshake one edge after the write
  uint64_t now = acq_any_beat ? 16 * acq_newest : 0;
  if (cycle_mode) {
    now = 0;
    for (const AcqBeat& b : acq_beats)
      if (b.edge <= p) now = 16 * b.k;
    if (!acq_beats.empty() && acq_beats.front().edge > p && acq_beats.size() == 4)
      warn("HANDOFF: the beats kept do not reach back to the request, start assumed from the oldest");
  }
  ho = Handoff();
  ho.active = true;
  ho.slot = s;
  ho.a = acq.handoff(pass, peak, handoff_lead & 0xFFFFFF, now);
  handoff_status = uint32_t(s) << 8;

  if (!cycle_mode) {
    handoff_end();
    return kOkay;
  }

  // request handshake one edge after the write, answer 60 edges later with the division, else one
  ho.perf = p;
  ho.answer = p + 1 + (ho.a.ok && ho.a.divide ? 60 : 1);
  ho.end_lo = ho.end_hi = ho.answer + (ho.a.ok ? 8 : 0);

  // The commit engine goes first on the shadow RAM, so a commit of another slot that reads it
  // between the answer and the end delays the end by up to 16 cycles.
  if (ho.a.ok && commit_busy_until + 24 >= ho.answer) ho.end_hi = ho.end_lo + 16;
  return kOkay;
}

void BgModel::Impl::handoff_settle(uint64_t edge) {
  if (cycle_mode && ho.active && edge > ho.end_hi) handoff_end();
}

// The handoff ends: refused by the answer, or its words written and the slot's commit requested
void BgModel::Impl::handoff_end() {
  ho.active = false;
  const unsigned s = ho.slot;

  // a HANDOFF refused at the same edge keeps the status fields
  const bool write_wins = cycle_mode && ho.refused_write >= ho.end_lo && ho.refused_write <= ho.end_hi;
  if (cycle_mode && ho.refused_write >= ho.end_lo && ho.refused_write <= ho.end_hi && ho.end_lo != ho.end_hi)
    warn("HANDOFF refused while the busy handoff may have ended: status fields assumed from the write");
  if (!ho.a.ok) {
    if (!write_wins) handoff_status = (uint32_t(s) << 8) | (1u << 3) | 2u;
    irq_status |= kIrqHandoffRefused;
    return;
  }
  if (!write_wins) handoff_status = (uint32_t(s) << 8) | 4u;
  SlotWords& w = slot[s].shadow;
  w.w[0] |= 1;
  w.w[1] = uint32_t(ho.a.start_int);
  w.w[2] = uint32_t(ho.a.start_int >> 32);
  w.w[3] = ho.a.start_frac;
  w.w[7] = uint32_t(ho.a.code_a) | (uint32_t(ho.a.code_b) << 16);
  slot[s].pending = true;
  sched[s].req_cycle = now_cycle();
  sched[s].req_pushed = samples_pushed;

  // a disabled slot is granted two edges after its pending bit rises, later behind other commits
  uint64_t n_lo, n_hi;
  if (cycle_mode) {
    const uint64_t d = div ? div : 320;
    const uint64_t grant = ho.end_hi + 2;
    const uint64_t wait = commit_busy_until > grant ? commit_busy_until - grant : 0;
    n_lo = last_tick_n(ho.end_lo);
    n_hi = last_tick_n(grant) + (wait + d - 1) / d;
  } else {
    n_lo = samples_pushed ? samples_pushed - 1 : 0;
    n_hi = n_lo + 1;
  }
  take_commit(s, n_lo, n_hi, false, cycle_mode && ho.end_lo == ho.end_hi ? ho.end_lo : ~0ull);
}

// One sample through the notch bank, or the last one again with a register write that its snapshot
// takes after the model ran it (notch bank section, flow and timing)
void BgModel::Impl::notch_run(bool redo) {
  uint64_t acc = notch_now();
  bool exact = false;
  if (redo) {
    acc = notch_stat.back().acc;
    exact = notch_stat.back().exact;
    notch_stat.pop_back();
    if (notch_pushed) notch_reports.pop_back();
    if (notch_set_pushed) notch_sets.pop_back();
    notch = notch_before;
  } else if (cycle_mode && !ticks.empty()) {
    // accepted three cycles after the tick, or 28 after the previous sample when that is later
    const uint64_t t = ticks.back().cycle + 3;
    const uint64_t prev = notch_stat.empty() ? 0 : notch_stat.back().acc + 28;
    acc = t >= prev ? t : prev;
    exact = t >= prev && (notch_stat.empty() || notch_stat.back().exact || t >= prev + 64);
  }
  notch_before = notch;
  int16_t y[3];
  notch.sample(notch_in, notch_ctrl, notch_cfg, cfg.e_en && notch_link, y);
  if (redo && (y[0] != notch_out[0] || y[1] != notch_out[1] || y[2] != notch_out[2]))
    error("notch bank: a late snapshot changed the filtered sample");
  for (int l = 0; l < 3; l++) notch_out[l] = y[l];

  NotchStat st;
  for (unsigned l = 0; l < 3; l++)
    for (unsigned i = 0; i < 8; i++)
      st.freq[l][i] = notch.freq(l, i) | (notch.limit(l, i) ? 0x10000u : 0u) | (notch.guard(l, i) ? 0x20000u : 0u);
  st.clip = notch.clip(0) | (uint32_t(notch.clip(1)) << 16);
  st.clip2 = notch.clip(2);
  st.acc = acc;
  st.exact = exact;
  notch_stat.push_back(st);
  if (notch_stat.size() > 4) notch_stat.pop_front();
  notch_pushed = false;
  notch_set_pushed = false;
  if (notch.reported()) {
    const uint64_t eff = cycle_mode ? acc + 4099 : acc + notch_units(4096 + 8);
    const BgNotchDly last = notch_reports.empty() ? notch_pub : notch_reports.back().rep;
    if (notch.report() != last) {
      notch_reports.push_back({eff, cycle_mode && exact, notch.report(), last});
      notch_pushed = true;
    }
    notch_sets.push_back({true, notch.samples() - 1, eff, notch.report()});
    if (notch_sets.size() > 64) notch_sets.pop_front();
    notch_set_pushed = true;
  }
}

// Delay reports whose time has come reach the registers and bg_track
void BgModel::Impl::notch_advance() {
  const uint64_t now = notch_now();
  for (const NotchReport& r : notch_reports)
    if (r.eff <= now) notch_pub = r.rep;
  while (notch_reports.size() > 1 && notch_reports.front().eff + notch_units(30000) < now) notch_reports.pop_front();
  if (notch_reports.size() == 1 && notch_reports.front().eff + notch_units(30000) < now) notch_reports.clear();
}

// A group's first window takes the newest report of a sample r < 4 m0 + 160, with 4 m0 + 159 - r
// not negative in 34 bits, or the zero report of reset. bg_track holds it as its current or
// previous set, with phasors computed from the DC_SHIFT of the set's last snapshot.
void BgModel::Impl::notch_latch(unsigned s, uint32_t m0) {
  size_t c = notch_sets.size();
  while (c > 0) {
    const NotchSet& e = notch_sets[c - 1];
    if (!e.indexed || bg_notch_report_before(m0, e.r)) break;
    c--;
  }
  if (c == 0) {
    error("slot " + std::to_string(s) + ": the notch report for m0 " + std::to_string(m0) +
          " has left the model's history");
    track.set_notch(BgNotchDly(), fe_ctrl);
    return;
  }
  c--;
  const NotchSet& chosen = notch_sets[c];

  // the window's result reaches bg_track between lo and hi, which takes a report within 100 cycles
  const uint64_t d = div ? div : 320;
  const uint64_t now = notch_now(), take = notch_units(100);
  const uint64_t lo = now + (cycle_mode ? 90 : 0);
  const uint64_t hi = now + (cycle_mode ? xr_queue_samples(300) * d : xr_queue_samples(300));
  if (c + 2 < notch_sets.size() && notch_sets[c + 2].eff <= hi + take)
    warn("slot " + std::to_string(s) + ": group's first window (m0 " + std::to_string(m0) +
         ") may reach tracking after its report left both sets, the rule's report assumed");

  // DC_SHIFT of the chosen set's last snapshot: while it is current, up to the arrival, and once the
  // next report is taken, around that report's publication
  uint64_t t_lo = lo > take ? lo - take : 0, t_hi = hi;
  if (c + 1 < notch_sets.size()) {
    const uint64_t e = notch_sets[c + 1].eff;
    const uint64_t e_lo = e > 2 * take ? e - 2 * take : 0;
    if (e + take < lo) {
      t_lo = e_lo;
      t_hi = e + take;
    } else if (e <= hi) {
      t_lo = std::min(t_lo, e_lo);
    }
  }
  unsigned k = dc_changes.front().k;
  bool open = false;
  for (const DcChange& x : dc_changes) {
    if (x.t <= t_hi) k = x.k;
    if (x.t > t_lo && x.t <= t_hi && x.t > 0) open = true;
  }
  if (open)
    warn("slot " + std::to_string(s) + ": DC_SHIFT changed while the notch set of a first window (m0 " +
         std::to_string(m0) + ") was taken, the newer value assumed");
  track.set_notch(chosen.rep, k);
}

uint64_t BgModel::Impl::xr_queue_samples(uint64_t extra_cycles) {
  const uint64_t d = div ? div : 320, n = samples_pushed;
  while (!job_issue_n.empty() && job_issue_n.front() + 4096 < n) job_issue_n.pop_front();
  // grow the span until it holds every job issued within it
  uint64_t jobs = 1, span = 0;
  for (int i = 0; i < 8; i++) {
    span = (extra_cycles + 160 * jobs + d - 1) / d + 2;
    uint64_t count = 1;
    for (uint64_t t : job_issue_n)
      if (t + span >= n) count++;
    if (count <= jobs) break;
    jobs = count;
  }
  return span;
}

// A table event of the cross-rate unit: applied to the unit, and to the copies held for recent
// decisions, whose outcome in the block may still see it
template <class F>
void BgModel::Impl::xr_event(F apply) {
  apply(xrate);
  for (XrPending& pd : xr_pending) {
    apply(pd.state);
    if (pd.warned) continue;
    if (pd.state.decide(pd.slot, pd.parity, pd.seq, pd.m0, pd.ntaps) != pd.decision) {
      pd.warned = true;
      warn("slot " + std::to_string(pd.slot) + " seq " + std::to_string(pd.seq) + " pulse " + std::to_string(pd.pulse) +
           ": a cross-rate table event shortly after the window could change its outcome in the block");
    }
  }
}

// The nulling unit takes the 250 kHz stream of the three channels; its publications go to tracking
// and the acquisition, which choose them by m_last, and its events to the host's counters.
void BgModel::Impl::null_sample(uint64_t m, const BgCplx16 x[3]) {
  BgNullEnd end;
  BgNullStat st;
  if (!null_if->sample(m, x, &end, &st)) return;
  null_stat = st;
  if (end.skipped) null_skip_count = sat_inc32(null_skip_count);
  if (end.sat) null_sat_count = sat_inc32(null_sat_count);
  if (end.published) {
    null_pub_count = sat_inc32(null_pub_count);
    null_status = (end.mat.ident ? 1u : 0u) | (end.mat.sat ? 2u : 0u);
    null_last = end.mat.m_last;
    track.publish(end.mat);
    acq.publish(end.mat);
  }
}

void BgModel::Impl::null_push(const NullEvent& e) {
  if (!cycle_mode) {
    null_events.push_back(e);
    null_run(0);
    return;
  }
  auto at = null_events.end();
  while (at != null_events.begin() && std::prev(at)->cycle > e.cycle) --at;
  null_events.insert(at, e);
}

void BgModel::Impl::null_run(uint64_t upto_cycle) {
  while (!null_events.empty() && (!cycle_mode || null_events.front().cycle <= upto_cycle)) {
    const NullEvent e = null_events.front();
    null_events.pop_front();
    if (e.beat) {
      null_beat_seen = true;
      null_beat_m = e.m;
      null_sample(e.m, e.x);
    } else {
      // An interval for samples the unit has passed (held back by a pause) meets the sample that
      // scans when it arrives or the next one, which the model does not time.
      const uint32_t hi = uint32_t(4 * null_beat_m) - 52;
      if (cycle_mode && null_beat_seen && BgNull::le(e.gate.first, hi))
        warn("slot " + std::to_string(e.gate.slot) +
             ": gate interval for samples already passed, the sample that removes it is open");
      null_if->gate(e.gate);
    }
  }
}

void BgModel::Impl::null_settings() {
  null_if->settings(null_cfg);
  track.set_den_e(null_cfg.den_e);
}

void BgModel::Impl::do_interval(unsigned s) {
  Sched& sc = sched[s];
  const SlotWords& w = slot[s].active;
  unsigned __int128 t0 = sc.g + ((unsigned __int128)(uint64_t(sc.p_i) * w.spacing()) << 32) -
                         ((unsigned __int128)w.track_pt() << 32);
  const uint32_t first = uint32_t(uint64_t(t0 >> 32));
  const uint32_t last = first + 4 * w.ntaps() - 1;
  xr_event([s, first, last](BgXrate& x) { x.interval(s, first, last); });
  // the nulling gate takes the interval of an enabled slot with its power at arrival
  NullEvent e{};
  if (cfg.e_en && xrate.gate_of(s, first, last, &e.gate)) {
    e.cycle = cycle_mode && !ticks.empty() ? ticks.back().cycle : 0;
    null_push(e);
  }
  if (sc.p_i + 1 < w.npulses()) {
    sc.p_i++;
  } else {
    sc.int_armed = false;
  }
}

void BgModel::Impl::group_done(const BgGroup& g) {
  remember_chain(g.hdr.slot);
  // the group's weights reach the host's weight status shortly before its record
  if (g.nullu_valid) {
    if (g.nullu.fallback) null_fallback_count = sat_inc32(null_fallback_count);
    if (g.nullu.slot < cfg.num_slots) {
      weight_status[g.nullu.slot].valid = true;
      weight_status[g.nullu.slot].u = g.nullu;
    }
  }
  BgRecord rec;
  BgUpd upd;
  std::string why;
  if (group_hook) group_hook(g);
  if (trace) {
    const BgGrpHdr& h = g.hdr;
    fprintf(stderr,
            "model: slot %u seq %u G %llu+%08x measured %u coast %d phase_err %d step %lld rate %lld env_err %d "
            "snr %d lock %d carrier_phase %08x sub %08x\n",
            h.slot, h.seq, (unsigned long long)h.g_int, h.g_frac, h.measured, int(h.coast), h.phase_err,
            (long long)h.phase_step, (long long)h.rate, h.env_err, h.snr, int(h.lock), h.carrier_phase, h.sub);
    for (int d = 0; d < 16; d++)
      fprintf(stderr, "model:   P[%d] %lld %lld\n", d, (long long)g.p[d].re, (long long)g.p[d].im);
    const BgTrack::SnrDebug& sd = track.last_snr();
    fprintf(stderr, "model:   snr num %llu den %llu Q %llu snr_g %d\n", (unsigned long long)sd.num,
            (unsigned long long)sd.den, (unsigned long long)sd.q, sd.snr_g);
  }
  // levels and events the ECD unit samples when the group enters it
  while (!tb_events.empty() && tb_events.front() <= now_cycle()) {
    ecd.time_event();
    tb_events.pop_front();
  }
  uint64_t inc = cycle_mode ? tb.stat_inc(now_cycle() ? now_cycle() - 1 : 0) : tb.inc();
  if (cycle_mode && tb.slew_active())
    warn("group record made while a slew runs: the TOAs' sample period depends on the record's cycle");
  ecd.set_div(div & 1023, inc);
  ecd.set_notch_built(cfg.notch_en);
  bool ok = ecd.group(g, &rec, &upd, &why);
  if (!why.empty()) error("slot " + std::to_string(g.hdr.slot) + " seq " + std::to_string(g.hdr.seq) + ": " + why);
  if (update_hook) update_hook(upd);
  const unsigned s = g.hdr.slot;
  if (g.amp_valid) {
    xr_amp_old.push_back({s, samples_pushed, xrate.take_undo(s), xr_queue_samples(600)});
    BgGroup gc = g;
    xr_event([gc, s](BgXrate& x) { x.amp(s, gc.amp_re, gc.amp_im); });
  }
  Sched& sc = sched[s];

  // update store: classified against the slot's seq now (the chain is assumed in time)
  if (sc.state != Main::kDisabled) {
    uint16_t age = uint16_t(sc.seq - upd.seq), span = uint16_t(sc.seq - sc.start_seq);
    if (age <= span) {
      if (age != 0) {
        sc.st_late = true;
        late_count = sat_inc32(late_count);
        irq_status |= kIrqLateUpdate;
      }
      sc.st_valid = true;
      sc.st_phase += upd.phase_step;
      sc.st_cycle += upd.cycle_shift;
      sc.st_rate = upd.rate;
    }
  }

  if (!ok) {
    warn("slot " + std::to_string(s) + " seq " + std::to_string(g.hdr.seq) + ": no record: " + why);
    return;
  }
  // records leaving the FIFO while the ring is disabled are discarded without a trace
  if (ring_ctrl & 1) records.push_back(rec);
  rec_prod_cycle[(uint32_t(s) << 16) | rec.seq()] = now_cycle();
  last_record_cycle = now_cycle();
  last_record_pushed = samples_pushed;

  // status block and lock and slip events (host section, slot status)
  if (s < cfg.num_slots) {
    Slot& sl = slot[s];
    sl.st_valid = true;
    sl.st_state = (uint32_t(uint8_t(rec.cycle())) << 8) | (uint32_t(rec.seq()) << 16);
    sl.st_snr = uint16_t(rec.snr());
    sl.st_ecd = uint16_t(rec.ecd());
    sl.st_ctoa = uint32_t(rec.ctoa());
    sl.st_etoa = uint32_t(rec.etoa());
    sl.st_time_ns = rec.time_ns();
    bool lock = rec.flags() & BgRecord::kLock;
    if (lock != bool((lock_state >> s) & 1)) {
      lock_event |= 1u << s;
      lock_state ^= 1u << s;
    }
    if (rec.flags() & BgRecord::kSlip) slip_event |= 1u << s;
  }
}

void BgModel::Impl::do_advance(unsigned s, uint64_t n) {
  Sched& sc = sched[s];
  const SlotWords& w = slot[s].active;
  if (sc.st_valid) sc.r = sc.st_rate;
  __int128 delta = ((__int128)w.gri_int() << 32) + w.gri_frac() + sc.r + sc.st_phase +
                   ((__int128)(10 * sc.st_cycle) << 32);
  sc.g = (unsigned __int128)((__int128)sc.g + delta) & kMask96;
  sc.late_flag = sc.st_late;
  sc.st_valid = false;
  sc.st_late = false;
  sc.st_phase = 0;
  sc.st_cycle = 0;
  sc.seq++;
  sc.parity = !sc.parity;
  sc.p = 0;
  sc.state = Main::kToken;
  sc.int_armed = true;
  sc.p_i = 0;

  sc.adv_recent = true;
  sc.adv_n = n;
  sc.adv_cycle = ticks.empty() ? now_cycle() : ticks.back().cycle;
  if (slot[s].pending) take_commit(s, n, n + 1, true);
}

// Commit at the commit point. n_lo..n_hi is the range of sample indices the host may have latched.
void BgModel::Impl::take_commit(unsigned s, uint64_t n_lo, uint64_t n_hi, bool at_advance, uint64_t pend_edge) {
  Slot& sl = slot[s];
  Sched& sc = sched[s];
  const SlotWords& w = sl.shadow;

  // A disabled slot's request with the commit engine idle is granted two edges after its pending
  // bit rises and answered 36 edges later, or 20 when refused (host section, commit). Otherwise the
  // scheduler grants within a few cycles of the request or the advance, and the host answers 21 to
  // 38 cycles after the grant, one at a time, so the answer lands within a window.
  const bool exact = cycle_mode && !at_advance && pend_edge != ~0ull &&
                     commit_busy_until + (commit_busy_exact ? 0 : 24) < pend_edge;
  const uint64_t grant = now_cycle() + (at_advance ? 96 : 8);
  const uint64_t start = commit_busy_until > grant ? commit_busy_until : grant;
  commit_busy_until = start + 40;
  commit_busy_exact = false;
  uint64_t answer_by = commit_busy_until + 24;
  sl.pending = false;
  sc.adv_recent = false;
  sc.pend_exact = false;
  sc.pend_clear_pushed = samples_pushed + 1;

  const unsigned p = w.npulses(), sp = w.spacing(), gri = w.gri_int(), nt = w.ntaps_raw();
  bool bad = p == 0 || p > 16 || sp < 320 || (sp & 3) != 0 || nt > 64;
  if (!bad && uint64_t(gri) < uint64_t(p - 1) * sp + 2000) bad = true;
  bool enabling = w.enable() && (!sl.enabled || w.restart());
  auto start_ok = [&](uint64_t n) {
    int64_t d = int64_t(w.start_int() - n);
    return d >= int64_t(start_lead & 0xFFFFFF) && d <= (int64_t(1) << 30);
  };
  if (!bad && enabling) {
    bool lo = start_ok(n_lo), hi = start_ok(n_hi);
    bool ok = lo;
    if (lo != hi) {
      if (commit_resolver) {
        ok = commit_resolver(s, n_lo);
      } else {
        warn("slot " + std::to_string(s) + ": start check at its limit, outcome assumed");
      }
    }
    if (!ok) bad = true;
  }
  if (trace)
    fprintf(stderr, "model: cycle %llu commit slot %u %s: n %llu..%llu ctrl %08x start %llu pulses %08x gri %08x track %08x enabled %d\n",
            (unsigned long long)now_cycle(), s, bad ? "refused" : "accepted", (unsigned long long)n_lo,
            (unsigned long long)n_hi, w.w[0], (unsigned long long)w.start_int(), w.w[6], w.w[4], w.w[8], int(sl.enabled));
  sc.last_refused = bad;
  if (exact) {
    // reads performed up to the answer's edge still see the pending bit
    const uint64_t answer = pend_edge + 2 + (bad ? 20 : 36);
    commit_busy_until = answer;
    commit_busy_exact = true;
    answer_by = answer + 1;
    sc.pend_exact = true;
  }
  sc.pend_clear_cycle = exact ? answer_by + 1 : answer_by;
  remember(0x218, answer_by - now_cycle(), 2);
  remember(0x200, answer_by - now_cycle(), 2);
  if (bad) {
    commit_err |= 1u << s;
    irq_status |= kIrqCommitRefused;
    if (sl.enabled && !at_advance) {
      // refused commit of an enabled slot outside an advance cannot happen
    }
    return;
  }

  // accepted: every unit takes the 16 words
  bool was_enabled = sl.enabled;
  sl.active = w;
  for (unsigned k = 0; k < 16; k++) {
    track.cfg_word(s, k, w.w[k], cfg.e_en ? w.weight2 : 0);
    ecd.cfg_word(s, k, w.w[k]);
  }
  {
    uint32_t words[16];
    for (unsigned k = 0; k < 16; k++) words[k] = w.w[k];
    xr_event([s, words](BgXrate& x) { x.commit(s, words); });
  }
  if (!w.enable()) {
    sl.enabled = false;
    sc.int_armed = false;
    sc.state = Main::kDisabled;
    sc.st_valid = false;
    sc.st_late = false;
    sc.st_phase = 0;
    sc.st_cycle = 0;
    return;
  }
  sl.enabled = true;
  if (!was_enabled || w.restart()) {
    sc.g = (((unsigned __int128)w.start_int()) << 32) | w.start_frac();
    sc.r = 0;
    sc.parity = false;
    sc.start_seq = sc.seq;
    sc.st_valid = false;
    sc.st_late = false;
    sc.st_phase = 0;
    sc.st_cycle = 0;
    sc.start_flag = true;
    sc.late_flag = false;
  }
  sc.p = 0;
  sc.state = Main::kToken;
  sc.int_armed = true;
  sc.p_i = 0;
}

// ------------------------------------------------------------------------------------------------
// Public wrappers

BgModel::BgModel(const BgConfig& cfg) : impl_(new Impl(cfg)) {
  impl_->reset();
  impl_->trace = getenv("BG_MODEL_TRACE") != nullptr;
}
BgModel::~BgModel() = default;
void BgModel::reset() { impl_->reset(); }

int BgModel::reg_write(uint16_t addr, uint32_t data, int dut_resp, uint8_t wstrb) {
  Impl& m = *impl_;
  m.handoff_settle(m.perf_edge());
  if (m.trace)
    fprintf(stderr, "model: cycle %llu write %04x %08x strb %x dut %d\n", (unsigned long long)m.now_cycle(), addr,
            data, wstrb, dut_resp);
  int want;
  // WEIGHT2 takes the shadow words' refusals, also in a build without the E channel
  const bool weight2 = addr >= 0x3000 && addr < 0x3080 && unsigned((addr - 0x3000) >> 2) < m.cfg.num_slots;
  const unsigned weight2_slot = (addr - 0x3000) >> 2;
  const bool claim_shadow = m.cycle_mode && m.ho.active && m.perf_edge() > m.ho.perf &&
                            ((addr >= 0x1000 && addr < 0x1800 && unsigned((addr - 0x1000) >> 6) == m.ho.slot) ||
                             (weight2 && weight2_slot == m.ho.slot));
  const bool claim_commit = m.cycle_mode && m.ho.active && addr == 0x1800 && ((data >> m.ho.slot) & 1) &&
                            (m.handoff_claims(m.ho.slot, m.perf_edge()) || m.handoff_open(m.perf_edge()));
  const bool claim_open = claim_commit && !m.handoff_claims(m.ho.slot, m.perf_edge());
  if (claim_open && dut_resp != kSlverr) {
    // the claim has ended in the block, and the handoff's pending bit takes the write's bit
    if (dut_resp < 0) m.warn("SLOT_COMMIT at the open end of a handoff: end assumed");
    const unsigned s = m.ho.slot;
    m.handoff_end();
    data &= ~(1u << s);
  }
  if (wstrb != 0xF || (addr & 3)) {
    want = kSlverr;
  } else if (claim_shadow) {
    // refused by the claim, or by the pending bit that ends it
    want = kSlverr;
  } else if (claim_commit && (!claim_open || dut_resp == kSlverr)) {
    // SLOT_COMMIT during the claim: refused, no pending bit set
    if (claim_open) m.warn("SLOT_COMMIT at the open end of a handoff: refused as the block did");
    want = kSlverr;
  } else if ((addr >= 0x1000 && addr < 0x1800 && unsigned((addr - 0x1000) >> 6) < m.cfg.num_slots &&
              m.pend_exact_now((addr - 0x1000) >> 6)) ||
             (weight2 && m.pend_exact_now(weight2_slot))) {
    // the commit of a disabled slot is still pending
    want = kSlverr;
  } else if (addr >= 0x1000 && addr < 0x1800 && unsigned((addr - 0x1000) >> 6) < m.cfg.num_slots &&
             !m.slot[(addr - 0x1000) >> 6].pending &&
             (m.cycle_mode ? m.now_cycle() < m.sched[(addr - 0x1000) >> 6].pend_clear_cycle
                           : m.samples_pushed < m.sched[(addr - 0x1000) >> 6].pend_clear_pushed)) {
    // shadow write racing the end of a commit: either answer is legal, the model follows the DUT
    unsigned s = (addr - 0x1000) >> 6;
    if (dut_resp == kOkay) {
      m.slot[s].shadow.w[(addr >> 2) & 15] = data;
      return kOkay;
    }
    if (dut_resp == kSlverr) return kSlverr;
    m.warn("shadow write of slot " + std::to_string(s) + " racing its commit, OKAY assumed");
    m.slot[s].shadow.w[(addr >> 2) & 15] = data;
    return -1;
  } else if (addr >= 0x4000 && addr < 0x6000 && unsigned((addr - 0x4000) >> 8) < m.cfg.num_slots &&
             (m.cycle_mode ? m.now_cycle() < m.sched[(addr - 0x4000) >> 8].pend_clear_cycle
                           : m.samples_pushed < m.sched[(addr - 0x4000) >> 8].pend_clear_pushed)) {
    // template write racing a commit that changes SLOT_ENABLED: either answer is legal
    unsigned s = (addr - 0x4000) >> 8;
    bool en = m.slot[s].enabled;
    m.slot[s].enabled = dut_resp == kSlverr;
    if (dut_resp < 0) m.slot[s].enabled = en;
    int r = m.write(addr, data);
    m.slot[s].enabled = en;
    if (dut_resp < 0) m.warn("template write of slot " + std::to_string(s) + " racing its commit");
    return dut_resp < 0 ? -1 : r;
  } else {
    uint32_t before_commit_req = 0;
    if (addr == 0x1800) {
      for (unsigned s = 0; s < m.cfg.num_slots; s++)
        if (((data >> s) & 1) && !m.slot[s].pending && !m.pend_exact_now(s)) before_commit_req |= 1u << s;
    }
    if ((addr == 0x200 || addr == 0x218) && wstrb == 0xF) {
      // a clear that meets a refusal the host may not have answered yet leaves the bit open
      for (unsigned s = 0; s < m.cfg.num_slots; s++) {
        const Impl::Sched& sc = m.sched[s];
        bool in_flight = m.cycle_mode ? m.now_cycle() < sc.pend_clear_cycle : m.samples_pushed < sc.pend_clear_pushed;
        if (!in_flight || !sc.last_refused) continue;
        if (addr == 0x200 && (data & kIrqCommitRefused)) m.irq_ambig |= kIrqCommitRefused;
        if (addr == 0x218 && ((data >> s) & 1)) m.cerr_ambig |= 1u << s;
        if (sc.pend_clear_cycle > m.ambig_until) m.ambig_until = sc.pend_clear_cycle;
      }
    }
    if (addr == 0x400 && m.cycle_mode) {
      m.acq_status_before = m.acq_status_word();
      m.acq_ctrl_edge = m.perf_edge();
    }
    want = m.write(addr, data);
    const bool notch_reg = addr == 0x600 || (addr >= 0x640 && addr < 0x6C0 && !(addr & 4)) ||
                           (m.cfg.e_en && (addr == 0x608 || (addr >= 0xA40 && addr < 0xA80 && !(addr & 4))));
    if (m.cycle_mode && m.cfg.notch_en && want == kOkay && notch_reg && !m.notch_stat.empty() &&
        m.perf_edge() <= m.notch_stat.back().acc) {
      // the bank takes its snapshot three cycles after the tick, which the model has already run
      if (!m.notch_stat.back().exact) m.warn("notch register written close to a sample whose acceptance is open");
      m.notch_run(true);
    }
    if (addr == 0x100 && want == kOkay) {
      uint32_t b = data & 0x1F;
      bool event = b == 1 || b == 2 || (b == 4 && m.tb.reg_read_slew_cycles() != 0);
      if (event) {
        uint64_t ev = (m.now_cycle() ? m.now_cycle() - 1 : 0) + 9;
        m.tb_events.push_back(ev);
        m.all_events.push_back(ev);
        if (m.all_events.size() > 256) m.all_events.pop_front();
      }
    }
    if (addr == 0x1800 && want == kOkay) {
      // the host latches the last tick's n at the grant, a few cycles after the write
      uint64_t last_n = m.cycle_mode ? m.last_tick_n(m.now_cycle() ? m.now_cycle() - 1 : 0)
                                     : (m.samples_pushed ? m.samples_pushed - 1 : 0);
      unsigned queued = 0, disabled_req = 0;
      for (unsigned s = 0; s < m.cfg.num_slots; s++)
        if (((before_commit_req >> s) & 1) && !m.slot[s].enabled) disabled_req++;
      for (unsigned s = 0; s < m.cfg.num_slots; s++) {
        if (!((before_commit_req >> s) & 1)) continue;
        Impl::Sched& sc = m.sched[s];
        sc.req_cycle = m.now_cycle();
        sc.req_pushed = m.samples_pushed;
        if (!m.slot[s].enabled) {
          // granted at once; the host handles grants one at a time, about 40 cycles each
          queued++;
          uint64_t spread = m.cycle_mode ? (40 * queued + 16) / (m.div ? m.div : 320) + 1 : 1;
          // the round robin picks the first of several, so only a lone request is timed exactly
          m.take_commit(s, last_n, last_n + spread, false, disabled_req == 1 ? m.perf_edge() : ~0ull);
        } else if (sc.adv_recent) {
          // request after the advance tick: taken there, open, or next advance
          uint64_t age = m.cycle_mode ? (m.now_cycle() - 1 - sc.adv_cycle) : 0;
          bool taken = false;
          if (m.cycle_mode && m.now_cycle() - 1 <= sc.adv_cycle) {
            taken = true;
          } else if (m.cycle_mode ? age <= uint64_t(kCommitOpenCycles)
                                  : m.samples_pushed == sc.adv_n + 1) {
            if (m.commit_resolver) {
              taken = m.commit_resolver(s, sc.adv_n);
            } else {
              m.warn("commit of slot " + std::to_string(s) + " in the open window after advance " +
                     std::to_string(sc.adv_n) + ", next advance assumed");
            }
          }
          if (taken) {
            // the slot's channels handle nothing between the advance and its token
            m.take_commit(s, sc.adv_n, sc.adv_n + 2, true);
          }
        }
      }
    }
    if (addr == 0x030C && want == kOkay &&
        (m.cycle_mode ? m.now_cycle() < m.last_record_cycle + 30000 : m.samples_pushed < m.last_record_pushed + 1000) &&
        m.last_record_pushed)
      m.warn("RING_CTRL written while a record may be on its way: whether it is written is open");
    if (addr == 0x0010 && want == kOkay && !(data & 2)) m.catch_up = true;
    if (addr == 0x0010 && want == kOkay && !(data & 2)) {
      for (unsigned s = 0; s < m.cfg.num_slots; s++)
        if (m.slot[s].enabled) {
          m.warn("SCHED_EN cleared with slots enabled: late windows and tokens are modelled only roughly");
          break;
        }
    }
    if (addr == 0x400 && want == kOkay) {
      // the unit acts on the strobe at the edge after the write; up to four edges after the launching
      // beat a START or STOP drops the pass, which the model has launched already
      if (m.cycle_mode && (data & 3) && m.acq.pass_pending() && m.perf_edge() + 1 <= m.acq_launch_edge)
        m.warn("acquisition START or STOP before the launch of a pass in the block: the dropped pass is not "
               "modelled");
      if ((data & 3) && m.acq.pass_pending()) {
        m.acq_aborted = true;
        m.acq_abort_cycle = m.now_cycle();
      }
      if (data & 4) m.acq.rearm();
      if (data & 1) {
        const bool ok = m.acq.start(m.acq_cfg());
        if (!ok) m.irq_status |= kIrqAcqRefused;
        // beats the model has made but the unit takes after the strobe's edge are folded
        if (ok && m.cycle_mode) {
          for (const Impl::AcqBeat& b : m.acq_beats)
            if (b.edge > m.perf_edge() + 1) m.acq.beat(b.k, b.c[0], b.c[1], b.c[2]);
        }
      } else if (data & 2) {
        m.acq.stop();
      }
    }
    if (addr >= 0x1000 && addr < 0x1800 && want == kOkay) m.shadow_written |= 1u << ((addr - 0x1000) >> 6);
    if (weight2 && m.cfg.e_en && want == kOkay) m.shadow_written |= 1u << weight2_slot;
    if (addr == 0x038 && want == kOkay) {
      const uint32_t v = m.xrate_ctrl;
      m.xr_event([v](BgXrate& x) { x.set_glb(v & 0xFFFF, (v >> 16) & 1); });
    }
    if (addr >= 0x800 && addr < 0x880 && want == kOkay) {
      int16_t w0[16], w1[16];
      for (int j = 0; j < 16; j++) {
        w0[j] = int16_t(m.ecd_w[0][j]);
        w1[j] = int16_t(m.ecd_w[1][j]);
      }
      m.ecd.set_weights(w0, w1);
    }
  }
  if (dut_resp >= 0 && want >= 0 && dut_resp != want) {
    m.error("write " + hex(addr) + " data " + hex(data) + ": response " + std::to_string(dut_resp) +
            ", expected " + std::to_string(want));
  }
  return want;
}

int BgModel::reg_read(uint16_t addr, uint32_t* data) {
  Impl& m = *impl_;
  m.handoff_settle(m.perf_edge());
  if (addr == 0x020) {
    // last tick at the performing edge
    uint64_t last;
    if (m.cycle_mode) {
      uint64_t e = m.now_cycle() >= 2 ? m.now_cycle() - 2 : 0;
      last = m.last_tick_n(e);
    } else {
      last = m.samples_pushed ? m.samples_pushed - 1 : 0;
    }
    m.sample_hi_latch = uint32_t(last >> 32);
    *data = uint32_t(last);
    return kOkay;
  }
  return m.read(addr, data);
}

bool BgModel::reg_check(uint16_t addr, uint32_t dut_data, int dut_resp, std::string* why) {
  Impl& m = *impl_;
  m.handoff_settle(m.perf_edge());
  uint32_t want = 0;
  std::vector<uint32_t> allowed;
  int rc;
  if (addr == 0x020 && m.cycle_mode) {
    uint64_t e = m.now_cycle() >= 2 ? m.now_cycle() - 2 : 0;
    uint64_t a = m.last_tick_n(e), b = m.last_tick_n(e ? e - 1 : 0);
    rc = reg_read(addr, &want);
    allowed = {uint32_t(a), uint32_t(b)};
    if (dut_data == uint32_t(b)) m.sample_hi_latch = uint32_t(b >> 32);
  } else if (addr == 0x134) {
    rc = reg_read(addr, &want);
    allowed = {want, m.tb.reg_read_alt()};
  } else if (addr == 0x200 && m.irq_ambig) {
    rc = reg_read(addr, &want);
    allowed = {want};
    const uint32_t ring = (1u << 2) | (1u << 3) | (1u << 4);
    if (((dut_data ^ want) & ~m.irq_ambig & ~ring) == 0) allowed.push_back(dut_data);
    if (!m.cycle_mode || m.now_cycle() > m.ambig_until) {
      // the answer has come: follow the design's outcome, which is one the specification allows
      m.irq_status = (m.irq_status & ~m.irq_ambig) | (dut_data & m.irq_ambig);
      m.irq_ambig = 0;
    }
  } else if (addr == 0x1800 || addr == 0x1804 || addr == 0x218) {
    // the host answers grants one at a time, some cycles after the model takes the commits, so each
    // recently committed slot's bit may still show its old value
    rc = reg_read(addr, &want);
    uint32_t free_bits = 0;
    for (unsigned s = 0; s < m.cfg.num_slots; s++) {
      bool recent = m.cycle_mode ? m.now_cycle() < m.sched[s].pend_clear_cycle
                                 : m.samples_pushed < m.sched[s].pend_clear_pushed;
      if (addr == 0x1800 && m.pend_exact_now(s)) {
        want |= 1u << s;
        recent = false;
      }
      if (recent) free_bits |= 1u << s;
    }
    if (addr == 0x218) {
      free_bits |= m.cerr_ambig;
      if (m.cerr_ambig && (!m.cycle_mode || m.now_cycle() > m.ambig_until)) {
        m.commit_err = (m.commit_err & ~m.cerr_ambig) | (dut_data & m.cerr_ambig);
        m.cerr_ambig = 0;
      }
    }
    allowed = {want};
    if (free_bits && ((dut_data ^ want) & ~free_bits) == 0) allowed.push_back(dut_data);
  } else {
    rc = reg_read(addr, &want);
    allowed = {want};
  }
  if (m.cfg.notch_en && (addr == 0x604 || (addr >= 0x644 && addr < 0x6C0 && (addr & 7) == 4))) {
    // A sample's status is written during its pass, from its acceptance to the end of the pass 28
    // cycles later (a notch's frequency 6 cycles after its read, the counts at the end), and the
    // read samples the cycle before its performing edge.
    const unsigned k = (addr - 0x640) >> 3;
    auto value = [&](const Impl::NotchStat& st) { return addr == 0x604 ? st.clip : st.freq[k >> 3][k & 7]; };
    const uint64_t y = m.now_cycle() >= 2 ? m.now_cycle() - 2 : 0;
    bool all_exact = m.cycle_mode;
    for (const auto& st : m.notch_stat) all_exact = all_exact && st.exact;
    if (all_exact) {
      allowed.clear();
      int newest = -1;
      for (int i = 0; i < int(m.notch_stat.size()); i++)
        if (m.notch_stat[i].acc <= y) newest = i;
      if (newest < 0) {
        allowed.push_back(0);
      } else {
        allowed.push_back(value(m.notch_stat[newest]));
        if (y < m.notch_stat[newest].acc + 34) allowed.push_back(newest > 0 ? value(m.notch_stat[newest - 1]) : 0u);
      }
    } else {
      for (const auto& st : m.notch_stat) allowed.push_back(value(st));
      if (m.samples_pushed < 4) allowed.push_back(0);
    }
  }
  if (m.cfg.notch_en && addr >= 0x6F0 && addr < 0x700) {
    // a report reaches the registers 4,096 cycles after the notch bank took its sample, which is a few
    // cycles after the sample's tick: either value is allowed close to that time
    m.notch_advance();
    const uint64_t now = m.notch_now(), slack = m.notch_units(16);
    const unsigned l = (addr >> 2) & 1;
    for (const auto& r : m.notch_reports) {
      if (!r.exact && now + slack >= r.eff && now <= r.eff + slack) {
        allowed.push_back(uint32_t(addr < 0x6F8 ? r.old.phase[l] : r.old.group[l]));
        allowed.push_back(uint32_t(addr < 0x6F8 ? r.rep.phase[l] : r.rep.group[l]));
      }
    }
  }
  if (addr == 0x528 && m.handoff_open(m.perf_edge())) {
    // the busy handoff may have ended: its outcome is allowed too
    uint32_t after = (uint32_t(m.ho.slot) << 8) | (m.ho.a.ok ? 4u : 0xAu);
    if (m.ho.refused_write != ~0ull && m.ho.refused_write >= m.ho.end_lo) after = m.handoff_status;
    allowed.push_back(after);
  }
  if (m.cycle_mode && m.ho.active && m.ho.a.ok && addr >= 0x1000 && addr < 0x1800 &&
      unsigned((addr - 0x1000) >> 6) == m.ho.slot && m.perf_edge() > m.ho.answer) {
    // the engine writes the handoff's words one per cycle after the answer
    const unsigned w = (addr >> 2) & 15;
    const BgHandoffAnswer& a = m.ho.a;
    const uint32_t ctrl = m.slot[m.ho.slot].shadow.w[0] | 1u;
    const uint32_t v[16] = {ctrl, uint32_t(a.start_int), uint32_t(a.start_int >> 32), a.start_frac, 0, 0, 0,
                            uint32_t(a.code_a) | (uint32_t(a.code_b) << 16)};
    if (w <= 3 || w == 7) allowed.push_back(v[w]);
  }
  if (addr == 0x418 && m.cycle_mode && m.acq_ctrl_edge != ~0ull && m.perf_edge() == m.acq_ctrl_edge + 1) {
    // the unit acts on ACQ_CTRL one edge after the write, so a read at that edge sees the status before
    allowed = {m.acq_status_before};
  } else if (addr == 0x418 && m.cycle_mode && m.acq_launch_edge && m.perf_edge() <= m.acq_launch_edge) {
    // the block launches the pass four edges after it takes the completing beat
    allowed = {m.acq_prelaunch_status};
  }
  if (addr == 0x418 && m.acq_aborted && (!m.cycle_mode || m.now_cycle() <= m.acq_abort_cycle + 2000))
    allowed.push_back(want | 1u);  // the aborted pass's chunk still drains
  const bool prelaunch = m.cycle_mode && m.acq_launch_edge && m.perf_edge() <= m.acq_launch_edge;
  if (m.acq.pass_pending() && !prelaunch && (addr == 0x418 || addr == 0x200 || (addr >= 0x480 && addr < 0x514))) {
    // the pending pass may already have ended in the block; once the block shows it, so does the model
    const bool write = !m.acq.done();
    uint32_t alt = want;
    if (addr == 0x418) {
      alt = (m.acq.folding() ? 1u : 0u) | 2u | (m.acq.err_depth() ? 4u : 0u) | (uint32_t(m.acq.pass()) << 16);
    } else if (addr == 0x200) {
      alt = want | (write ? kIrqAcqDone : 0u);
    } else if (write) {
      const BgAcqTable& t = m.acq.pending();
      if (addr < 0x500) {
        const BgAcqPeak& p = t.peaks[(addr - 0x480) >> 4];
        const uint32_t v[4] = {p.valid ? p.offset : 0u, p.valid ? ((p.code_set ? 1u : 0u) | 2u) : 0u,
                               p.valid ? uint32_t(p.energy) : 0u, p.valid ? uint32_t(p.energy >> 32) : 0u};
        alt = v[(addr >> 2) & 3];
      } else {
        const uint32_t v[5] = {t.pass, t.gri, t.gri_frac, uint32_t(t.origin), uint32_t(t.origin >> 32)};
        alt = v[(addr - 0x500) >> 2];
      }
    }
    allowed.push_back(alt);
    if (dut_data == alt && alt != want && (addr != 0x200 || ((dut_data ^ want) & kIrqAcqDone))) m.acq_finish();
  }
  if (!reg_known(addr)) return true;
  auto ol = m.old_values.find(addr);
  if (ol != m.old_values.end()) {
    for (const auto& o : ol->second) {
      bool recent = m.cycle_mode ? m.now_cycle() <= o.cycle + o.cycles_ok : m.samples_pushed <= o.pushed + o.samples_ok;
      if (recent) allowed.push_back(o.value);
    }
  }
  if (addr == 0x200) {
    // ring writer causes follow the memory's timing, which the model does not follow
    const uint32_t ring = (1u << 2) | (1u << 3) | (1u << 4);
    for (uint32_t& v : allowed) v &= ~ring;
    dut_data &= ~ring;
  }
  if (dut_resp != rc) {
    *why = "read " + hex(addr) + ": response " + std::to_string(dut_resp) + ", expected " + std::to_string(rc);
    return false;
  }
  for (uint32_t v : allowed)
    if (v == dut_data) return true;
  *why = "read " + hex(addr) + ": got " + hex(dut_data) + ", expected " + hex(want);
  if (allowed.size() > 1) *why += " or " + hex(allowed[1]);
  return false;
}

bool BgModel::reg_known(uint16_t addr) const { return impl_->known(addr); }

std::deque<BgRecord>& BgModel::records() { return impl_->records; }
std::deque<BgRecord>& BgModel::pulse_records() { return impl_->pulse_records; }

void BgModel::note_drop() { impl_->drops_noted++; }

bool BgModel::match_record(const BgRecord& dut, std::string* why) {
  Impl& m = *impl_;
  if (dut.type() == 0x02) {
    for (auto it = m.pulse_records.begin(); it != m.pulse_records.end(); ++it) {
      if (it->slot() != dut.slot()) continue;
      BgRecord want = *it;
      m.pulse_records.erase(it);
      if (m.drops_noted) {
        want.beat[0] |= uint64_t(BgRecord::kDroppedBefore) << 32;
        m.drops_noted = 0;
      }
      BgRecord d2 = dut;
      const uint64_t f9 = uint64_t(BgRecord::kDroppedBefore) << 32;
      if (!(want.beat[0] & f9)) d2.beat[0] &= ~f9;
      if (want == d2) return true;
      *why = "pulse record slot " + std::to_string(dut.slot()) + " seq " + std::to_string(dut.seq()) + " pulse " +
             std::to_string(dut.pulse_index()) + ": " + want.diff(dut) + " (expected " + want.str() + ")";
      return false;
    }
    *why = "unexpected pulse record: " + dut.str();
    return false;
  }
  for (auto it = m.records.begin(); it != m.records.end(); ++it) {
    if (it->slot() != dut.slot() || it->type() != dut.type()) continue;
    BgRecord want = *it;
    m.records.erase(it);
    if (m.drops_noted) {
      want.beat[0] |= uint64_t(BgRecord::kDroppedBefore) << 32;
      m.drops_noted = 0;
    }
    // flag 9 follows the ring writer's timing: compare it only when the harness reported drops
    BgRecord w2 = want, d2 = dut;
    const uint64_t f9 = uint64_t(BgRecord::kDroppedBefore) << 32;
    if (!(want.beat[0] & f9)) d2.beat[0] &= ~f9;
    // flag 2 follows the record's own cycle: an event between the model's and the block's timing of
    // this record or of the slot's previous one may land in either
    {
      const unsigned s = dut.slot() & 31;
      uint64_t prod = m.now_cycle();
      auto pc = m.rec_prod_cycle.find((uint32_t(s) << 16) | dut.seq());
      if (pc != m.rec_prod_cycle.end()) {
        prod = pc->second;
        m.rec_prod_cycle.erase(pc);
      }
      bool open = false;
      for (uint64_t ev : m.all_events)
        if ((ev > m.slot_last_prod[s] && ev <= m.slot_last_match[s]) || (ev > prod && ev <= m.now_cycle()))
          open = true;
      m.slot_last_prod[s] = prod;
      m.slot_last_match[s] = m.now_cycle();
      const uint64_t f2 = uint64_t(BgRecord::kTimeStep) << 32;
      if (open) {
        w2.beat[0] &= ~f2;
        d2.beat[0] &= ~f2;
      }
    }
    if (w2 == d2) return true;
    *why = "record slot " + std::to_string(dut.slot()) + " seq " + std::to_string(dut.seq()) + ": " +
           want.diff(dut) + " (expected " + want.str() + ")";
    return false;
  }
  *why = "unexpected record: " + dut.str();
  return false;
}

uint64_t BgModel::sample_index() const { return impl_->strobes; }
uint64_t BgModel::samples_pushed() const { return impl_->samples_pushed; }
bool BgModel::irq() const { return (impl_->irq_status_view() & impl_->irq_enable) != 0; }
uint32_t BgModel::irq_status() const { return impl_->irq_status_view(); }
bool BgModel::slot_enabled(unsigned s) const { return s < 32 && impl_->slot[s].enabled; }

uint64_t BgModel::next_commit_point(unsigned s) const {
  const Impl& m = *impl_;
  if (s >= 32 || !m.slot[s].enabled) return ~uint64_t(0);
  const Impl::Sched& sc = m.sched[s];
  const SlotWords& w = m.slot[s].active;
  if (sc.state == Impl::Main::kAdvance || sc.state == Impl::Main::kWindow)
    return g_int(sc.g) + w.gri_int() - 768;
  // token armed: G is already the next group's start
  return g_int(sc.g) + w.gri_int() - 768;
}

bool BgModel::commit_open(unsigned s) const {
  const Impl& m = *impl_;
  if (s >= 32 || !m.slot[s].enabled) return false;
  const Impl::Sched& sc = m.sched[s];
  uint64_t cp = next_commit_point(s);
  if (m.samples_pushed + 2 >= cp && m.samples_pushed <= cp + 1) return true;
  if (sc.adv_recent) {
    if (m.cycle_mode) return m.now_cycle() - 1 - sc.adv_cycle <= uint64_t(kCommitOpenCycles) + 2;
    return m.samples_pushed <= sc.adv_n + 1;
  }
  return false;
}

bool BgModel::slot_time(unsigned s, uint64_t* gi, uint32_t* gf, uint16_t* seq) const {
  if (s >= 32) return false;
  const Impl::Sched& sc = impl_->sched[s];
  *gi = g_int(sc.g);
  *gf = g_frac(sc.g);
  *seq = sc.seq;
  return impl_->slot[s].enabled;
}

void BgModel::set_commit_resolver(std::function<bool(unsigned, uint64_t)> f) {
  impl_->commit_resolver = std::move(f);
}
const std::vector<std::string>& BgModel::errors() const { return impl_->errors; }
const std::vector<std::string>& BgModel::warnings() const { return impl_->warnings; }
const std::vector<BgModel::OpenMark>& BgModel::open_marks() const { return impl_->open_marks; }
void BgModel::set_trace(bool on) { impl_->trace = on; }
void BgModel::on_job(std::function<void(const BgCorrRsp&)> f) { impl_->job_hook = std::move(f); }
void BgModel::on_group(std::function<void(const BgGroup&)> f) { impl_->group_hook = std::move(f); }
void BgModel::on_update(std::function<void(const BgUpd&)> f) { impl_->update_hook = std::move(f); }
void BgModel::on_pulse(std::function<void(const BgRecord&)> f) { impl_->pulse_hook = std::move(f); }
bool BgModel::acq_pass_pending() const { return impl_->acq.pass_pending(); }
void BgModel::acq_pass_done() { impl_->acq_finish(); }
