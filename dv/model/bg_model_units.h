// Unit-level types and entry points of the reference model (tracking, ECD, scheduler pieces)
#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "bg_model.h"

// nulling types of bg_null.h and bg_model_null.h, which include this header
struct BgNullMat;
struct BgNullPair;

// Cancel request of a window (bg_cancel_t), filled by the cross-rate unit
struct BgCancel {
  bool en = false;
  unsigned slot = 0;
  bool code_neg = false;
  int16_t offset = 0;
  BgCplx16 amp[3];  // loop 0, loop 1, E channel (0 without the E channel)
};

// Job descriptor (bg_job_t) as far as the units after the queue use it
struct BgJob {
  bool token = false;  // BG_JOB_TOKEN, else a window
  unsigned slot = 0;
  uint16_t seq = 0;
  bool parity = false;
  bool start = false;
  unsigned pulse = 0;
  bool last = false;
  bool data = false;
  bool code_neg = false;
  bool blank = false;
  bool lost = false;
  bool late = false;  // late update applied to this group (token)
  uint32_t m0 = 0;
  uint32_t sub = 0;
  unsigned ntaps = 64;
  bool cancel_en = false;
  BgCancel cancel;
  uint64_t g_int = 0;
  uint32_t g_frac = 0;
  BgTime ts;
  unsigned npulses = 0;
};

enum class BgRes { kOk, kBlank, kLost, kToken };

// Notch delay report (bg_notch_dly_t), 2^-16 samples, per channel (loop 0, loop 1, E)
struct BgNotchDly {
  int32_t phase[3] = {0, 0, 0};
  int32_t group[3] = {0, 0, 0};
  bool operator==(const BgNotchDly& o) const {
    for (int l = 0; l < 3; l++)
      if (phase[l] != o.phase[l] || group[l] != o.group[l]) return false;
    return true;
  }
  bool operator!=(const BgNotchDly& o) const { return !(*this == o); }
};

// One correlator result per job (16 points per channel for kOk; c2 is zero without the E channel)
struct BgCorrRsp {
  BgJob job;
  BgRes res = BgRes::kToken;
  std::array<BgCplx64, 16> c0{}, c1{}, c2{};
};

// Predicted pulse interval of an enabled slot with its power (bg_gate_t)
struct BgGate {
  unsigned slot = 0;
  uint32_t first = 0, last = 0;
  uint64_t power = 0;  // 33 bits
};

// Result of the adaptive weight computation (tracking section, adaptive weights)
enum class BgWeightFall { kNone, kZeroSig, kDen, kShift, kRange };
struct BgWeights {
  BgWeightFall fall = BgWeightFall::kNone;
  int32_t u_re[3] = {0, 0, 0}, u_im[3] = {0, 0, 0};  // Q3.15
  // intermediate values, for unit tests
  unsigned sh = 0, sb = 0, sn = 0;
  int e = 0, t = 0;
  int64_t den = 0;
  uint64_t rec = 0;
  int64_t f_re = 0, f_im = 0;
};

// Responses of a station with the slot's signature under the programmed weights: w^T alpha
// (measured) and w^T beta (steered), exact, before they are fitted to the CORDIC
struct BgSwitchResp {
  int64_t m_re = 0, m_im = 0;
  int64_t s_re = 0, s_im = 0;
};

// Weights a group used ({slot, adaptive, fallback, u} on nullu_o)
struct BgNullU {
  unsigned slot = 0;
  bool adaptive = false, fallback = false;
  int32_t u_re[3] = {0, 0, 0}, u_im[3] = {0, 0, 0};
};

// Group result header (bg_grp_hdr_t)
struct BgGrpHdr {
  unsigned slot = 0;
  uint16_t seq = 0;
  bool parity = false;
  bool start = false;
  bool late = false;
  bool coast = false;
  unsigned measured = 0, blanked = 0, lost = 0;
  bool cancelled = false;
  uint64_t g_int = 0;
  uint32_t g_frac = 0;
  BgTime ts;
  uint32_t sub = 0;
  int32_t phase_err = 0;   // 2^-32 turns
  int64_t phase_step = 0;  // 2^-32 samples
  int64_t rate = 0;        // 2^-32 samples per group
  int32_t env_err = 0;     // 2^-16 samples
  int16_t snr = 0;         // 2^-8 dB
  bool lock = false;
  bool lock_chg = false;
  uint32_t carrier_phase = 0;  // 2^-32 turns
  BgNotchDly notch;            // report latched at the group's first window
  bool adaptive = false;       // adaptive weights used
  bool fallback = false;       // fell back to the programmed weights
  bool sig_switch = false;     // the group switched the source of its look direction
  int16_t switch_phase = 0;    // d of the switch, 2^-16 turns
};

struct BgGroup {
  BgGrpHdr hdr;
  std::array<BgCplx64, 16> p{};  // accumulated points (32-bit values)
  // per-loop amplitude beat for the canceller (tracking section, Amplitude); only for a group that is
  // not coast
  bool amp_valid = false;
  int32_t amp_re[3] = {0, 0, 0}, amp_im[3] = {0, 0, 0};
  bool nullu_valid = false;  // the build has the E channel, so the weights below are sent
  BgNullU nullu;             // weights the group used, sent after the group
};

// Data-pulse points sent to the data-pulse unit
struct BgPpmPulse {
  unsigned slot = 0;
  uint16_t seq = 0;
  bool parity = false;
  BgTime ts;  // group time of the open group's token
  unsigned pulse = 0;
  uint32_t sub = 0;
  uint32_t ref_phase = 0;
  std::array<BgCplx64, 16> c{};
};

// True when report r (34-bit sample index) may serve a group whose first window starts at m0:
// 4 m0 + 159 - r is not negative in 34 bits (tracking section, notch rotation)
inline bool bg_notch_report_before(uint32_t m0, uint64_t r) {
  const uint64_t mask = (uint64_t(1) << 34) - 1;
  return ((4 * uint64_t(m0) + 159 - r) & mask) < (uint64_t(1) << 33);
}

// Tracking unit (tracking section)
class BgTrack {
 public:
  // e_built is CFG.e_en: without the E channel c2, w_2 and amp_2 are zero and no matrix is taken
  explicit BgTrack(bool e_built = true);
  ~BgTrack();
  BgTrack(const BgTrack&) = delete;
  BgTrack& operator=(const BgTrack&) = delete;
  void reset();
  // one config broadcast beat; ext is cfg_i.ext, the slot's WEIGHT2, taken with word 10
  void cfg_word(unsigned slot, unsigned word, uint32_t data, uint32_t ext = 0);
  // a publication on bg_null's mat_* port
  void publish(const BgNullMat& m);
  // NULL_LOAD.DEN_E as it stands (read when a group's weights are computed)
  void set_den_e(unsigned den_e) { den_e_ = den_e & 63; }
  // Notch set for the next first window: a report (zeros without the notch bank) and the DC_SHIFT
  // its phasors were computed with. A group latches it at its first window.
  void set_notch(const BgNotchDly& d, unsigned dc_shift = 10);
  void set_notch(int32_t tau0, int32_t tau1) {
    BgNotchDly d;
    d.phase[0] = tau0;
    d.phase[1] = tau1;
    set_notch(d);
  }
  // One correlator result. Returns true when it closes a group and fills *grp. Data pulses are
  // appended to *ppm when ppm is not null.
  bool result(const BgCorrRsp& r, BgGroup* grp, std::vector<BgPpmPulse>* ppm = nullptr);

  // Pieces, exposed for unit tests
  struct Rot {
    int32_t re, im;
  };
  static Rot notch_rotation(int64_t delay);  // delay t_l = tau_l + Ddc[k], 2^-16 samples
  static int32_t dc_delay(unsigned dc_shift);  // Ddc[k]
  static int32_t snr_log2(uint64_t x);  // L(x), 2^-12 log2 units
  static int16_t snr_estimate(uint64_t num, uint64_t den, unsigned n, int8_t snr_ofs);
  struct SnrDebug {
    uint64_t num = 0, den = 0, q = 0;
    int16_t snr_g = 0;
  };
  const SnrDebug& last_snr() const { return last_snr_; }
  // weight computation of the tracking section on a chosen matrix, a signature and the
  // programmed weights (Q1.15)
  static BgWeights null_weights(const BgNullMat& m, const int64_t sig_re[3], const int64_t sig_im[3],
                                const int32_t w_re[3], const int32_t w_im[3], unsigned den_e);
  static BgSwitchResp switch_responses(const BgNullMat& m, const int64_t sig_re[3], const int64_t sig_im[3],
                                       const int32_t w_re[3], const int32_t w_im[3]);
  // steps 1 and 2: alpha = sig >>> sh in 16 bits and beta = (M alpha) >>> sb in 18 bits
  static void steer(const BgNullMat& m, const int64_t sig_re[3], const int64_t sig_im[3], int64_t al_re[3],
                    int64_t al_im[3], int64_t be_re[3], int64_t be_im[3], unsigned* sh, unsigned* sb);
  // c = r >>> s with the smallest s that fits both components into 32 bits
  static void fit32(int64_t* re, int64_t* im);
  // d = (t_new - t_old) mod 2^16 from the CORDIC's angles (0 for a zero vector)
  static int16_t switch_phase(int64_t new_re, int64_t new_im, int64_t old_re, int64_t old_im);
  void signature(unsigned slot, int64_t re[3], int64_t im[3], unsigned* nsig) const;
  const BgNullPair& matrices() const { return *mats_; }

 private:
  struct SlotState;
  std::vector<SlotState>* st_;
  bool e_built_ = true;
  unsigned den_e_ = 16;
  BgNullPair* mats_;
  void choose_weights(SlotState& s, const BgJob& first);
  void update_signature(SlotState& s, bool lock_before);
  Rot rot_[3];
  BgNotchDly published_;
  unsigned dc_shift_ = 10;
  SnrDebug last_snr_;
};

// ECD unit and group record (ECD section)
struct BgUpd {
  unsigned slot = 0;
  uint16_t seq = 0;
  int64_t phase_step = 0;  // 2^-32 samples
  int64_t rate = 0;        // 2^-32 samples per group
  int8_t cycle_shift = 0;
};

class BgEcd {
 public:
  BgEcd();
  ~BgEcd();
  BgEcd(const BgEcd&) = delete;
  BgEcd& operator=(const BgEcd&) = delete;
  void reset();
  void cfg_word(unsigned slot, unsigned word, uint32_t data);
  void set_weights(const int16_t w0[16], const int16_t w1[16]);  // ECD_W0, ECD_W1
  void set_div(unsigned div, uint64_t inc);  // DIV and the running increment (16.32 ns)
  // CFG.notch_en; the delays come with each group's header
  void set_notch_built(bool built);
  void time_event();  // tb_event_i pulse: sets every slot's time-step bit
  // One group result: the record and the group update
  bool group(const BgGroup& g, BgRecord* rec, BgUpd* upd, std::string* why);

  // Pieces, exposed for unit tests
  static int32_t quarter_sine(unsigned k);  // T[k]
  static void cos_sin(uint32_t carrier_phase, int32_t* cs, int32_t* sn);
  struct Last {
    __int128 a = 0, b = 0, a1 = 0, b1 = 0;
    int64_t p = 0;
    int64_t tau12 = 0, m = 0, k = 0;
    bool counts = false;
    int64_t x[16] = {};
  };
  const Last& last() const { return last_; }  // intermediate values of the last group

 private:
  struct State;
  State* st_;
  Last last_;
};

// Data-pulse demodulator (data-pulse section)
struct BgPpmSettings {
  bool en = false;
  unsigned noff = 0;       // PPM_CTRL[3:1]
  int16_t offset[8] = {};  // PPM_OFFSET[i], 2^-8 samples
};

struct BgPpmResult {
  int32_t e = 0;       // phase offset, 2^-16 turns
  int64_t M[8] = {};   // full metrics
  unsigned b = 0, E = 0;
  int32_t m[8] = {};   // reported metrics
  int32_t dt = 0;      // 2^-12 samples
  int32_t theta = 0;
};

class BgPpm {
 public:
  static int32_t cos_table(unsigned n);  // COS[n]
  static int32_t sin_table(unsigned n);  // SIN[n]
  static BgPpmResult measure(const BgPpmPulse& p, const BgPpmSettings& s);
  // Pulse record; `dropped` counts this unit's own drops since its previous record
  static BgRecord record(const BgPpmPulse& p, const BgPpmSettings& s, unsigned dropped = 0);
};

// Cross-rate blanking and canceller (interface specification, cross-rate blanking and cancelling)
struct BgXrateDecision {
  bool blank = false;
  BgCancel cancel;
  unsigned interferers = 0;
  uint32_t overlap = 0;  // other stations' slots with an interval over the window (bit y for slot y)
  bool operator==(const BgXrateDecision& o) const {
    return blank == o.blank && cancel.en == o.cancel.en && cancel.slot == o.cancel.slot &&
           cancel.code_neg == o.cancel.code_neg && cancel.offset == o.cancel.offset &&
           cancel.amp[0] == o.cancel.amp[0] && cancel.amp[1] == o.cancel.amp[1] &&
           cancel.amp[2] == o.cancel.amp[2];
  }
  bool operator!=(const BgXrateDecision& o) const { return !(*this == o); }
};

class BgXrate {
 public:
  explicit BgXrate(bool cancel_built = true);
  void reset();
  void set_glb(unsigned guard, bool cancel_en);  // XRATE_CTRL
  // config broadcast of an accepted commit, all 16 words (words 0, 7 and 15 are kept)
  void commit(unsigned slot, const uint32_t words[16]);
  // INTERVAL event of bg_sched; for an enabled slot returns true and fills *gate (when not null)
  // with the interval and the slot's power for bg_null's gate
  bool interval(unsigned slot, uint32_t first, uint32_t last, BgGate* gate = nullptr);
  // amplitude beat of bg_track, per channel (loop 0, loop 1, E)
  void amp(unsigned slot, const int32_t (&re)[3], const int32_t (&im)[3]);
  void amp(unsigned slot, const int32_t (&re)[2], const int32_t (&im)[2]) {
    const int32_t r3[3] = {re[0], re[1], 0}, i3[3] = {im[0], im[1], 0};
    amp(slot, r3, i3);
  }
  // a token passes: every token empties the pending state and ages U, one with start set clears
  // every table of the slot and the orders of its pairs
  void token(unsigned slot, bool start);
  // Decision for a window of `slot` in a group of parity `parity` (job.parity); tokens and lost
  // windows are not passed here
  BgXrateDecision decide(unsigned slot, bool parity, uint16_t seq, uint32_t m0, unsigned ntaps);
  // Canceller on the samples s[0 .. count-1] (window samples m0 + index) of channel `loop`
  static void cancel_samples(const BgCancel& c, unsigned loop, const BgCplx16 taps[64], BgCplx16* s,
                             unsigned count);

  // the gate interval of a slot's interval: false when the slot is not enabled
  bool gate_of(unsigned slot, uint32_t first, uint32_t last, BgGate* gate) const {
    if (!en_[slot & 31]) return false;
    gate->slot = slot & 31;
    gate->first = first;
    gate->last = last;
    gate->power = a_[slot & 31].p;
    return true;
  }

  // Per-slot amplitude tables: P and the parity L of the last beat, and per group parity q the
  // measured power U with its held set H, span T, age G and clamp mark K (loop parts only), the cancelled power V
  // with its source S, the cancel amplitude C with its clamp mark Z and whether a beat of that
  // parity arrived; pending W with its span, the parity of the last unblanked window and whether a
  // cancelled window was added (with its source)
  struct Power {
    uint64_t p = 0;
    uint64_t u[2] = {0, 0}, v[2] = {0, 0};
    uint32_t held[2] = {0, 0};
    uint32_t span_first[2] = {0, 0}, span_last[2] = {0, 0};
    unsigned age[2] = {0, 0};
    bool u_clamped[2] = {false, false}, c_clamped[2] = {false, false};
    unsigned src[2] = {0, 0};
    BgCplx16 c[2][3];
    bool arrived[2] = {false, false};
    bool last = false;  // parity of the last beat
    uint32_t pending = 0;
    uint32_t pending_first = 0, pending_last = 0;
    bool pending_joined = false;  // an unblanked window since the last token or beat
    bool pending_parity = false, pending_cancel = false;
    unsigned pending_src = 0;
  };
  // Order of a pair as the windows of one slot read it
  enum class Order : uint8_t { kNone, kOtherLouder, kOwnLouder, kEven };
  uint64_t power(unsigned slot) const { return a_[slot & 31].p; }
  uint64_t measured(unsigned slot, unsigned q) const { return a_[slot & 31].u[q & 1]; }
  uint64_t cancelled(unsigned slot, unsigned q) const { return a_[slot & 31].v[q & 1]; }
  unsigned cancel_source(unsigned slot, unsigned q) const { return a_[slot & 31].src[q & 1]; }
  BgCplx16 cancel_amp(unsigned slot, unsigned q, unsigned loop) const {
    return a_[slot & 31].c[q & 1][loop < 3 ? loop : 0];
  }
  // H_q(s), the slots whose pulses U_q(s) may hold, and W(s), the slots that overlapped the
  // unblanked windows of s since its last amplitude or token (bit y for slot y)
  uint32_t held(unsigned slot, unsigned q) const { return a_[slot & 31].held[q & 1]; }
  uint32_t pending(unsigned slot) const { return a_[slot & 31].pending; }
  // the order of pair (x, y) as the windows of x read it
  Order order(unsigned x, unsigned y) const { return order_[x & 31][y & 31]; }
  const Power& power_state(unsigned slot) const { return a_[slot & 31]; }
  void set_power_state(unsigned slot, const Power& p) { a_[slot & 31] = p; }

  // What one amplitude beat of a slot may change: its own tables and the orders of its pairs.
  // take_undo before the beat, undo to see the tables as if it had not arrived.
  struct Undo {
    unsigned slot = 0;
    Power power;
    Order row[32] = {}, col[32] = {};
  };
  Undo take_undo(unsigned slot) const;
  void undo(const Undo& u);

 private:
  struct Entry {
    bool valid = false;
    uint32_t first = 0, last = 0;
    bool code = false;
    bool parity = false;  // group parity of the slot when the interval arrived
    bool disabled = false;
  };
  bool built_;
  unsigned guard_ = 0;
  bool cancel_en_ = false;
  bool en_[32] = {};
  unsigned station_[32] = {}, npulses_[32] = {}, ratio_[32] = {}, gain_[32] = {}, ratio_cancel_[32] = {};
  bool allowed_[32] = {};
  uint32_t code_[32] = {};
  unsigned p_count_[32] = {};
  bool parity_[32] = {};
  static constexpr unsigned kEntries = 4;  // most recent intervals kept per slot
  Entry e_[32][kEntries];
  unsigned next_[32] = {};
  Power a_[32];
  Order order_[32][32] = {};

  void form_orders(unsigned x, uint64_t u, bool loop_clamped);
  void drop_pairs(unsigned s);
};

// Notch bank (notch bank section): both loops and the E channel, one sample at a time
class BgNotch {
 public:
  BgNotch();
  void reset();
  // Sample n (counted since reset) of both loops, DC removed, with NOTCH_CTRL and NOTCH_CFG as seen
  // at its acceptance (CFG.notch_en already folded into ctrl bit 0). Returns the filtered samples.
  void sample(const int16_t x[2], uint32_t ctrl, const uint32_t cfg[2][8], int16_t y[2]);
  // the three channels with NOTCH_CFG[2] and the link bit (NOTCH_LINK) as seen at the acceptance
  void sample(const int16_t x[3], uint32_t ctrl, const uint32_t cfg[3][8], bool link, int16_t y[3]);
  uint64_t samples() const { return n_; }
  // true when the last sample had n mod 256 = 255, so a new report was computed
  bool reported() const { return reported_; }
  const BgNotchDly& report() const { return report_; }
  uint16_t freq(unsigned l, unsigned i) const { return written_ ? uint16_t(f_[l][i] >> 16) : 0; }
  uint32_t freq_word(unsigned l, unsigned i) const { return written_ ? f_[l][i] : 0; }  // full F
  bool limit(unsigned l, unsigned i) const { return written_ && lim_[l][i]; }
  bool guard(unsigned l, unsigned i) const { return written_ && guard_[l][i]; }
  uint16_t clip(unsigned l) const { return clip_[l]; }

  static int32_t cos_table(unsigned j);  // T[j], j = 0 .. 256
  static int32_t cos_q15(unsigned theta);
  // Per-notch phase, spread and curvature in 2^-24 turns for c, k, d, and the spread of the
  // log-magnitude in 2^-20 (delay report)
  static void notch_angles(int32_t c, unsigned k, unsigned d, int32_t* phase, int32_t* spread,
                           int32_t* curve = nullptr, int64_t* slope = nullptr);
  // Report of one channel's running notches, cascade order, in 2^-16 samples
  struct Sect {
    int32_t c;
    unsigned k, d;
  };
  static void channel_report(const std::vector<Sect>& set, int32_t* phase, int32_t* group);

 private:
  uint64_t n_ = 0;
  bool written_ = false;
  bool reported_ = false;
  uint32_t snap_ctrl_ = 0, snap_cfg_[3][8] = {};
  bool snap_link_ = false;
  int32_t s1_[3][8] = {}, s2_[3][8] = {};
  uint32_t f_[3][8] = {};
  bool lim_[3][8] = {};
  bool guard_[3][8] = {};
  uint16_t clip_[3] = {0, 0, 0};
  BgNotchDly report_;
};

// Acquisition unit (acquisition section)
struct BgAcqCfg {
  unsigned mode = 0;  // 0 SUM16, 1 SUM8, 2 and 3 SUM4
  uint32_t gri = 0, gri_frac = 0;
  unsigned folds = 16, pulses = 8, spacing = 1000;
  uint16_t code_ma = 0, code_mb = 0, code_sa = 0, code_sb = 0;
  uint32_t taps[16] = {};
};

struct BgAcqPeak {
  bool valid = false;
  bool code_set = false;
  uint32_t offset = 0;
  uint64_t energy = 0;
};

struct BgAcqTable {
  uint16_t pass = 0;
  uint32_t gri = 0, gri_frac = 0;
  uint64_t origin = 0;
  uint16_t code_ma = 0, code_mb = 0, code_sa = 0, code_sb = 0;
  BgAcqPeak peaks[8];
};

struct BgHandoffAnswer {
  bool ok = false;
  bool divide = false;  // the projection needed its division (the answer takes 60 cycles)
  uint64_t start_int = 0;
  uint32_t start_frac = 0;
  uint16_t code_a = 0, code_b = 0;
};

class BgAcq {
 public:
  explicit BgAcq(unsigned fold_depth = 16384);
  ~BgAcq();
  BgAcq(const BgAcq&) = delete;
  BgAcq& operator=(const BgAcq&) = delete;
  void reset();
  // START strobe with the settings of its cycle: false when refused (settings error)
  bool start(const BgAcqCfg& c);
  void stop();
  void rearm();
  // one 62.5 kHz beat (index m) of the three channels; true when it completed an accumulation and
  // a pass started (its result waits in pending() until finish_pass())
  bool beat(uint64_t m, BgCplx16 loop0, BgCplx16 loop1, BgCplx16 loop2 = BgCplx16());
  // a publication on bg_null's mat_* port (never made without the E channel)
  void publish(const BgNullMat& m);
  const BgNullPair& matrices() const { return *mats_; }
  const BgNullMat& accumulation_matrix() const;
  // z_k = sat16(rnd(sum_j M_kj x_j, 15)), k = 0, 1 (acquisition section, nulling)
  static void null_fold(const BgNullMat& m, const BgCplx16 x[3], BgCplx16 z[2]);
  bool pass_pending() const { return pending_valid_; }
  const BgAcqTable& pending() const { return pending_; }
  // the pending pass ends: its table is written unless the table is frozen
  void finish_pass();
  BgHandoffAnswer handoff(uint16_t pass, unsigned peak, uint32_t lead, uint64_t now) const;

  bool busy() const { return folding_ || pending_valid_; }
  bool folding() const { return folding_; }
  bool done() const { return done_; }
  bool err_depth() const { return err_; }
  uint16_t pass() const { return pass_; }
  const BgAcqTable& table() const { return table_; }
  uint64_t beats() const { return beats_; }  // beats taken since reset

  // pass arithmetic on a full bank (exposed for unit tests): energies E_h[o] for o < Lc
  static void energies(const BgAcqCfg& c, unsigned lc, unsigned folds, const std::vector<BgCplx64>& bank0,
                       const std::vector<BgCplx64>& bank1, std::vector<uint64_t>* e0, std::vector<uint64_t>* e1);
  static void pick_peaks(const std::vector<uint64_t>& e0, const std::vector<uint64_t>& e1, BgAcqPeak out[8]);

 private:
  unsigned depth_;
  BgAcqCfg cfg_;
  bool folding_ = false, err_ = false, done_ = false;
  uint16_t pass_ = 0;
  uint64_t beats_ = 0;
  // fold state
  std::vector<BgCplx64> bank_[2][2];  // [bank][loop]
  unsigned cur_ = 0;
  unsigned f_ = 0, e_ = 0, written_ = 0, n_f_ = 0;
  uint64_t phi_ = 0;
  uint64_t origin_ = 0;
  bool first_ = true;
  unsigned lint_ = 0, lc_ = 0;
  uint64_t lfrac_ = 0;
  unsigned folds_ = 16;
  BgAcqTable table_, pending_;
  bool pending_valid_ = false;
  BgNullPair* mats_;
  BgNullMat* acc_mat_;
  void begin_accumulation();
};
