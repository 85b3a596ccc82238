// Unit-level types and entry points of the reference model (tracking, ECD, scheduler pieces)
#pragma once

#include <array>
#include <cstdint>

#include "bg_model.h"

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
  uint64_t g_int = 0;
  uint32_t g_frac = 0;
  BgTime ts;
  unsigned npulses = 0;
};

enum class BgRes { kOk, kBlank, kLost, kToken };

// One correlator result per job (16 points per loop for kOk)
struct BgCorrRsp {
  BgJob job;
  BgRes res = BgRes::kToken;
  std::array<BgCplx64, 16> c0{}, c1{};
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
};

struct BgGroup {
  BgGrpHdr hdr;
  std::array<BgCplx64, 16> p{};  // accumulated points (32-bit values)
};

// Data-pulse points sent to the data-pulse unit
struct BgPpmPulse {
  unsigned slot = 0;
  uint16_t seq = 0;
  unsigned pulse = 0;
  uint32_t sub = 0;
  uint32_t ref_phase = 0;
  std::array<BgCplx64, 16> c{};
};

// Tracking unit (tracking section)
class BgTrack {
 public:
  BgTrack();
  ~BgTrack();
  BgTrack(const BgTrack&) = delete;
  BgTrack& operator=(const BgTrack&) = delete;
  void reset();
  void cfg_word(unsigned slot, unsigned word, uint32_t data);
  // Notch phase delays tau_l in 2^-16 samples (0 without the notch bank)
  void set_notch(int32_t tau0, int32_t tau1);
  // One correlator result. Returns true when it closes a group and fills *grp. Data pulses are
  // appended to *ppm when ppm is not null.
  bool result(const BgCorrRsp& r, BgGroup* grp, std::vector<BgPpmPulse>* ppm = nullptr);

  // Pieces, exposed for unit tests
  struct Rot {
    int32_t re, im;
  };
  static Rot notch_rotation(int32_t tau);
  static int32_t snr_log2(uint64_t x);  // L(x), 2^-12 log2 units
  static int16_t snr_estimate(uint64_t num, uint64_t den, unsigned n, int8_t snr_ofs);
  struct SnrDebug {
    uint64_t num = 0, den = 0, q = 0;
    int16_t snr_g = 0;
  };
  const SnrDebug& last_snr() const { return last_snr_; }

 private:
  struct SlotState;
  std::vector<SlotState>* st_;
  Rot rot_[2];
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
  void set_notch(bool built, int32_t pd0, int32_t pd1, int32_t gd0, int32_t gd1);
  void time_event();  // tb_event_i pulse: sets every slot's time-step bit
  // One group result: the record and the group update
  bool group(const BgGroup& g, BgRecord* rec, BgUpd* upd, std::string* why);

  // Pieces, exposed for unit tests
  static int32_t quarter_sine(unsigned k);  // T[k]
  static void cos_sin(uint32_t carrier_phase, int32_t* cs, int32_t* sn);
  struct Last {
    __int128 a = 0, b = 0;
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
