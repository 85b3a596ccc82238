// Transaction-level reference model of bg_top
//
// The model is written from the interface specification and the unit sections only. It has two
// levels that share one state:
//
//   cycle level   BgModel::cycle() advances one clock. It runs the strobe divider, the ADC pairing
//                 (framing errors, inserted zero samples), the time base and the PPS generator, and it
//                 pushes every completed sample into the sample level. pps_o, pps_fine_o and
//                 adc_sample_o are exact per cycle.
//   sample level  BgModel::push_sample() takes one sample (one per strobe, in order) with the time of
//                 day of its strobe cycle. Front end, scheduler, correlator, tracking, ECD and record
//                 assembly run here, in sample order. A harness that does not care about cycles may
//                 drive this level alone (no cycle() calls); it then supplies the timestamps.
//
// Cycle numbering and register access timing
//   Cycle 0 is the cycle that starts at the second rising edge after rst_n rises (the first cycle in
//   which the internal reset is high at the edge that ends it). Call reset() while rst_n is low, then
//   cycle() once per cycle from cycle 0 on, passing that cycle's adc_valid_i/adc_a_i/adc_b_i, and
//   compare the returned adc_sample_o, pps_o and pps_fine_o with the DUT's outputs of the same cycle.
//
//   Call reg_write() / reg_read() before the cycle() call of the cycle in which the DUT shows bvalid /
//   rvalid for the first time for that access (cycle b). The host section performs an access at the
//   edge that starts cycle b - 1 (accepted at edge k, performed at edge k + 2, valid after edge k + 3),
//   so the model puts a write in effect from cycle b - 1 (a TB_CMD strobe lies in cycle b - 1) and a
//   read returns what was captured at that edge (for TB_SNAP the visible time of cycle b - 2). Pass the
//   DUT's response as dut_resp: the model then checks it and, where the specification leaves the
//   response open (a shadow write racing the end of its slot's commit), follows the DUT.
//   reg_write() returns the response the DUT must give (0 OKAY, 2 SLVERR, -1 either is legal).
//   reg_read() returns the response and the data. reg_check() compares a read against every value the
//   specification allows at that moment.
//
//   Sample-level values (slot status, LOCK_STATE, LOCK_EVENT, SLIP_EVENT, LOST/LATE counts) follow the
//   DUT's processing latency; the model has them as soon as the deciding sample is in, so compare them
//   when the chain is idle (reg_check() also accepts the value before the latest update).
//
// Sample-level harnesses
//   Without cycle() calls, push_sample() (or adc_sample()) drives the sample level directly, and
//   reg_write() between two pushes lies after the tick of the last pushed sample.
//
// Commit timing
//   A commit of a disabled slot is taken at once (its start check uses the last tick's n, with the
//   spread of the host's one-at-a-time grant handling allowed). With the commit engine idle its
//   pending bit then reads 1, and refuses shadow writes, exactly up to the answer's edge (host
//   section, commit). A HANDOFF claims its slot, edge by edge, up to the edge that sets the pending
//   bit (host section, handoff). A commit of an enabled slot is taken at
//   the slot's next ADVANCE event (scheduler section), which the model places at the tick of
//   n = floor(G) + GRI - 768. A request performed before that tick is taken there; one
//   performed more than kCommitOpenCycles cycles after it waits for the next advance; in between the
//   outcome is open and the model asks the resolver (set_commit_resolver()); without one it assumes
//   "next advance" and notes it in warnings(). commit_open() tells a harness when a write would land
//   in such a window, so exact tests can avoid it.
//
// Records
//   records() holds the expected records in the order the chain produces them. match_record()
//   compares a DUT record with the oldest expected record of the same slot (order is specified within
//   a slot only). Flag 9 ("a record was dropped before this one") depends on the ring writer's timing
//   and is compared only as far as the harness reported drops (note_drop()). Flag 2 (time step) is
//   compared unless a time-base event fell where the model's and the block's record timing differ.
//   Records made while RING_CTRL.ENABLE is 0 are not expected. Data-pulse records (type 0x02) are
//   compared in full, with bit 41 handled like flag 9.
//
// Open in time (a case that the block may resolve either way shows in warnings()): cross-rate
// decisions near an interval, amplitude or commit, a DC_SHIFT write near a group's notch set, and
// the end of an acquisition pass (see acq_pass_pending()). README.rst lists them with their
// reasons. Group updates that arrive late at the
// scheduler are outside the model (the model's chain is always in time).

// Unit-level entry points (BgFe, bg_corr_window, BgCordic, BgTrack, BgEcd ...) are declared at the end
// of this file, on the types of the unit sections, so that unit tests use the same code.

#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

// ---------------------------------------------------------------------------------------------------
// Build configuration (bg_pkg::bg_cfg_t)

struct BgConfig {
  bool notch_en = true;
  bool cancel_en = true;
  bool ppm_en = true;
  bool e_en = true;
  unsigned num_slots = 32;
  unsigned fold_depth = 16384;
  unsigned axi_addr_w = 40;

  static BgConfig full() { return BgConfig{}; }
  static BgConfig reduced() {
    BgConfig c;
    c.notch_en = c.cancel_en = c.ppm_en = c.e_en = false;
    return c;
  }
  static BgConfig pnr() {
    BgConfig c;
    c.fold_depth = 1024;
    return c;
  }
};

// ---------------------------------------------------------------------------------------------------
// Time of day: 48-bit seconds, 32-bit nanoseconds, 16-bit visible fraction plus 16 hidden bits

struct BgTime {
  uint64_t sec = 0;   // [47:0]
  uint32_t ns = 0;    // 0 .. 10^9-1
  uint32_t frac = 0;  // 2^-32 ns (visible part is frac >> 16)

  uint16_t frac16() const { return uint16_t(frac >> 16); }
  bool operator==(const BgTime& o) const { return sec == o.sec && ns == o.ns && frac == o.frac; }
  bool operator!=(const BgTime& o) const { return !(*this == o); }
  // Visible time only (sec, ns, frac16), as carried on bg_time_t
  bool same_visible(const BgTime& o) const {
    return sec == o.sec && ns == o.ns && frac16() == o.frac16();
  }
  std::string str() const;
};

// ---------------------------------------------------------------------------------------------------
// Cycle-level time base, strobe divider and PPS (time-base section)

struct BgCycleIn {
  bool adc_valid = false;
  int16_t adc_a = 0;
  int16_t adc_b = 0;
  int16_t adc_e = 0;  // adc_e_i, ignored without the E channel
};

struct BgCycleOut {
  bool adc_sample = false;  // adc_sample_o in this cycle
  bool pps = false;         // pps_o in this cycle
  uint8_t pps_fine = 0;     // pps_fine_o in this cycle
  bool pps_skip = false;    // err_o.pps_skip of the time base in this cycle (internal)
  BgTime now;               // time of day in this cycle (the value of this cycle, before the update)
  bool irq = false;         // irq_o as far as the model can time it (see reg_read notes)
};

// Standalone time base (time-base section) for unit tests; BgModel owns one.
//
// Cycle numbering: cycle 0 is the first cycle in which the internal reset is high at the rising edge that
// ends it (the cycle that starts at the second rising edge after rst_n rises). cycle() returns the
// outputs of the next cycle (cycle_count() before the call) and must be called once per cycle, in
// order. A register access is passed in before the cycle() call of the cycle in which the DUT shows
// bvalid or rvalid for the first time (call it cycle b): the host section performs the access at the
// edge that starts cycle b - 1, so a write is in effect from cycle b - 1 (a TB_CMD strobe is in cycle
// b - 1) and a read returns what the registers held at that edge (the visible time of cycle b - 2).
class BgTbase {
 public:
  BgTbase();
  ~BgTbase();
  BgTbase(const BgTbase&) = delete;
  BgTbase& operator=(const BgTbase&) = delete;
  void reset();

  // Register interface of the time-base block (offsets 0x100..0x15C). Returns 0 OKAY or 2 SLVERR.
  int reg_write(uint16_t addr, uint32_t data);
  int reg_read(uint16_t addr, uint32_t* data);
  // Second value a read may legally return (the register definition leaves the cycle of a sticky set
  // or of the last tick open by one cycle); equals the first when there is no choice.
  uint32_t reg_read_alt() const;
  uint32_t reg_read_slew_cycles() const;  // TB_SLEW_CYCLES register

  // One clock: outputs of cycle cycle_count(), then the count advances.
  BgCycleOut cycle();

  uint64_t cycle_count() const;       // index of the next cycle
  BgTime visible(uint64_t x) const;   // T(x) for x in the last 32 cycles (hidden bits dropped)
  BgTime accumulator() const;         // A of the last cycle returned (full precision)
  uint64_t inc() const;               // INC register value in use (16.32 ns)
  uint64_t stat_inc(uint64_t x) const;  // increment that takes T(x) to T(x + 1)
  bool slew_active() const;

  // PPS placement rule: true when t <= edge < t + inc (edge being the next second plus offset at or
  // after t), with the fine code floor(32 (edge - t) / inc). t and offset in 2^-32 ns within a second.
  static bool pps_place(uint64_t t_ns32, uint64_t offset_ns32, uint64_t inc, uint8_t* fine);
  // One time-of-day update with addend v (2^-32 ns, signed)
  static BgTime add(const BgTime& a, __int128 v);

  struct State;

 private:
  State* st_;
};

// ---------------------------------------------------------------------------------------------------
// Records

struct BgRecord {
  uint64_t beat[4] = {0, 0, 0, 0};

  // beat 0
  uint8_t type() const { return uint8_t(beat[0]); }
  unsigned slot() const { return unsigned(beat[0] >> 8) & 31; }
  bool parity_b() const { return (beat[0] >> 13) & 1; }
  uint16_t seq() const { return uint16_t(beat[0] >> 16); }
  uint16_t flags() const { return uint16_t(beat[0] >> 32); }
  unsigned blanked() const { return unsigned(beat[0] >> 48) & 31; }
  unsigned lost() const { return unsigned(beat[0] >> 56) & 31; }
  unsigned pulse_index() const { return unsigned(beat[0] >> 60) & 15; }  // pulse records
  // flags
  enum : uint16_t {
    kLock = 1u << 0,
    kSlip = 1u << 1,
    kTimeStep = 1u << 2,
    kCancelled = 1u << 3,
    kNotchActive = 1u << 4,
    kLateUpdate = 1u << 5,
    kLostData = 1u << 6,
    kCoast = 1u << 7,
    kStart = 1u << 8,
    kDroppedBefore = 1u << 9,
    kAdaptive = 1u << 10,
    kFallback = 1u << 11,
    kSigSwitch = 1u << 12,
  };
  // beat 1
  uint32_t time_ns() const { return uint32_t(beat[1]); }
  uint32_t time_sec() const { return uint32_t(beat[1] >> 32); }
  // beat 2
  int32_t ctoa() const { return int32_t(uint32_t(beat[2])); }  // 2^-8 ns
  int32_t etoa() const { return int32_t(uint32_t(beat[2] >> 32)); }
  // beat 3
  int16_t ecd() const { return int16_t(uint16_t(beat[3])); }  // 0.25 ns
  int8_t cycle() const { return int8_t(uint8_t(beat[3] >> 16)); }
  unsigned accumulated() const { return unsigned(beat[3] >> 24) & 31; }
  int16_t snr() const { return int16_t(uint16_t(beat[3] >> 32)); }  // 2^-8 dB
  uint16_t start_lo() const { return uint16_t(beat[3] >> 48); }

  bool operator==(const BgRecord& o) const {
    return beat[0] == o.beat[0] && beat[1] == o.beat[1] && beat[2] == o.beat[2] &&
           beat[3] == o.beat[3];
  }
  bool operator!=(const BgRecord& o) const { return !(*this == o); }
  std::string str() const;                      // decoded, one line
  std::string diff(const BgRecord& dut) const;  // field-by-field differences, empty if equal
};

// ---------------------------------------------------------------------------------------------------
// Top-level model

class BgModel {
 public:
  static const int kCommitOpenCycles;  // open window after an advance tick, in cycles

  explicit BgModel(const BgConfig& cfg);
  ~BgModel();
  BgModel(const BgModel&) = delete;
  BgModel& operator=(const BgModel&) = delete;
  void reset();  // rst_n asserted: control state to reset values, memories kept

  // Cycle level
  BgCycleOut cycle(const BgCycleIn& in);
  const BgTbase& tbase() const;
  uint64_t cycle_count() const;  // index of the next cycle
  // adc_sample_o of the next cycle() call, as the registers stand now (a harness without the block
  // drives the converter from it)
  bool strobe_due() const;

  // Sample level: one call per sample, in order, with the time of its strobe cycle (visible time,
  // hidden bits zero). `inserted` marks a zero sample put in by the framing logic. cycle() calls this
  // itself; a sample-level harness calls it directly.
  void push_sample(int16_t a, int16_t b, const BgTime& ts, bool inserted = false);
  void push_sample(int16_t a, int16_t b, int16_t e, const BgTime& ts, bool inserted = false);
  // Sample-level convenience: timestamp from an ideal time base (time 0 at sample 0, DIV * INC per
  // sample with the current DIV and INC registers).
  void adc_sample(int16_t a, int16_t b, int16_t e = 0);

  // Registers
  int reg_write(uint16_t addr, uint32_t data, int dut_resp = -1, uint8_t wstrb = 0xF);
  int reg_read(uint16_t addr, uint32_t* data);
  uint32_t reg_read(uint16_t addr) {
    uint32_t d = 0;
    reg_read(addr, &d);
    return d;
  }
  // Reads addr in the model and compares with the DUT's response and data; false with *why when the
  // DUT's value is not one the specification allows now.
  bool reg_check(uint16_t addr, uint32_t dut_data, int dut_resp, std::string* why);
  // False for registers whose value the model does not compute (acquisition status and peaks, notch
  // frequencies and delays); reg_read() then returns 0 and the harness must not compare them.
  bool reg_known(uint16_t addr) const;

  // Records
  std::deque<BgRecord>& records();
  std::deque<BgRecord>& pulse_records();  // expected data-pulse records, in the order made
  bool match_record(const BgRecord& dut, std::string* why);
  void note_drop();  // the DUT dropped a record (any counted drop), so the next written one has flag 9

  // State
  uint64_t sample_index() const;    // strobes issued so far (index of the next strobe)
  uint64_t samples_pushed() const;  // samples delivered (index of the next tick)
  bool irq() const;
  uint32_t irq_status() const;
  bool slot_enabled(unsigned slot) const;
  // Sample index of the slot's next commit point (its next ADVANCE tick), or ~0 when disabled
  uint64_t next_commit_point(unsigned slot) const;
  // True while a SLOT_COMMIT write for this slot would land in an open window
  bool commit_open(unsigned slot) const;
  // Scheduler view of a slot: current group start G and its sequence number (for tests and traces)
  bool slot_time(unsigned slot, uint64_t* g_int, uint32_t* g_frac, uint16_t* seq) const;

  // Resolver for open commit outcomes: return true if the DUT took the commit of `slot` at the
  // advance whose tick is sample `point`.
  void set_commit_resolver(std::function<bool(unsigned slot, uint64_t point)> f);

  // Check failures found inside the model: an outcome outside the allowed set, a DUT response that
  // differs from the one required. Empty when clean.
  const std::vector<std::string>& errors() const;
  // Things the model cannot follow exactly (a feature outside its scope was used, an open outcome was
  // assumed); results after such a warning are not exact.
  const std::vector<std::string>& warnings() const;
  // Records that stop being exact at an open cross-rate decision, from group `seq` of `slot` on.
  // The window's outcome depends on when another slot's amplitude reaches the block (`via` 32), or
  // the window lies under an interval of slot `via`, which has a mark of its own and may already
  // differ in the block. One mark per warning of that kind, in the order the model made them.
  struct OpenMark {
    unsigned slot;
    uint16_t seq;
    unsigned via;
  };
  const std::vector<OpenMark>& open_marks() const;

  void set_trace(bool on);

  // Taps on the model's internal streams, in the order the model produces them (per slot this is the
  // DUT's order): every job the scheduler pushes (tokens and windows, with the correlator's result),
  // every group result of the tracking unit, and every group update sent to the scheduler.
  void on_job(std::function<void(const struct BgCorrRsp&)> f);
  void on_group(std::function<void(const struct BgGroup&)> f);
  void on_update(std::function<void(const struct BgUpd&)> f);
  // every pulse record the data-pulse unit makes (also while the ring is disabled)
  void on_pulse(std::function<void(const BgRecord&)> f);

  // Acquisition: a pass's result is exact, its end time is not. While a pass is pending, reg_check()
  // accepts the status and table before and after it, and the first read that shows the block's
  // pass ended ends it in the model too; a harness that sees done_evt (ACQ_DONE, or ACQ_STATUS done
  // with the new PEAK_PASS) may call acq_pass_done() instead.
  bool acq_pass_pending() const;
  void acq_pass_done();

  struct Impl;

 private:
  std::unique_ptr<Impl> impl_;
};

// ---------------------------------------------------------------------------------------------------
// Unit-level entry points

// Front end (front-end section): one loop, real 1 MSPS samples in, 250 kHz and 62.5 kHz complex out.
struct BgCplx16 {
  int16_t re = 0, im = 0;
  bool operator==(const BgCplx16& o) const { return re == o.re && im == o.im; }
};
struct BgCplx64 {
  int64_t re = 0, im = 0;
  bool operator==(const BgCplx64& o) const { return re == o.re && im == o.im; }
};

class BgFe {
 public:
  BgFe();
  void reset();
  void set_dc_shift(unsigned s);
  // DC removal of one real sample (the notch hook sits after it); returns the DC-free sample
  int16_t dc_remove(int16_t x);
  // Everything after the notch hook for sample index n: returns true when a 250 kHz output is
  // produced (*out250) and sets *has62/*out62 when a 62.5 kHz output is produced too.
  bool mix_decimate(uint64_t n, int16_t x, BgCplx16* out250, bool* has62, BgCplx16* out62);
  // Whole chain for one loop
  bool push(uint64_t n, int16_t x, BgCplx16* out250, bool* has62, BgCplx16* out62);

 private:
  struct State;
  std::shared_ptr<State> st_;
};

// Correlator (correlator section): 16 delay points of one loop for one window.
// s: the 250 kHz samples s[m0 .. m0 + 15 + ntaps - 1]; h: template taps (saturated); code_neg: pulse sign.
std::array<BgCplx64, 16> bg_corr_window(const BgCplx16* s, const BgCplx16* h, unsigned ntaps,
                                        bool code_neg);

// Library CORDIC (library section), bit-exact to bg_cordic with its parameters
struct BgCordicResult {
  int64_t x = 0, y = 0;
  uint32_t angle = 0;  // turns, 2^-ANGLE_W
  bool zero = false;
};
class BgCordic {
 public:
  BgCordic(unsigned in_w = 16, unsigned angle_w = 16, unsigned iter = 16, unsigned guard = 2,
           unsigned angle_guard = 4);
  BgCordicResult vector(int64_t x, int64_t y) const;
  BgCordicResult rotate(int64_t x, int64_t y, uint32_t angle) const;

 private:
  unsigned in_w_, angle_w_, iter_, guard_, angle_guard_;
  std::vector<uint64_t> atan_;  // atan(2^-i) in turns, 2^-(angle_w + angle_guard)
};

// Library divider (library section): quo = floor(num * 2^frac_w / den) with its flags
struct BgDivResult {
  uint64_t quo = 0, rem = 0;
  bool div_zero = false, overflow = false;
};
BgDivResult bg_div(uint64_t num, uint64_t den, unsigned num_w, unsigned den_w, unsigned quo_w,
                   unsigned frac_w);

// Slot phase reference of the interface specification: phi(t) = -frac(t/10) in 2^-32 turns
uint32_t bg_phase_ref(uint64_t t_int, uint32_t t_frac);

// Window placement of the interface specification
struct BgWindow {
  uint64_t m0 = 0;   // first 250 kHz sample (as a full index; the descriptor carries [31:0])
  uint32_t sub = 0;  // 2^-32 of a 250 kHz sample
};
BgWindow bg_window_place(uint64_t g_int, uint32_t g_frac, unsigned pulse, unsigned spacing,
                         unsigned track_pt, unsigned fe_delay_q4);

// Tracking and ECD: BgTrack and BgEcd in bg_model_units.h
#include "bg_model_units.h"
