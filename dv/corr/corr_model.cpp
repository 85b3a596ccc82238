// Bit-accurate model of bg_corr's results, written from doc/units/corr.rst, called from tb_corr
#include <cstdint>
#include <map>
#include <vector>

namespace {

struct Cplx {
  int64_t re;
  int64_t im;
};

// Stored template words, {im[31:16], re[15:0]}
uint32_t templates[32][64];
// Every baseband sample ever written, by full index m: loop 0, loop 1 and the E channel
std::map<int64_t, Cplx> channel[3];
int64_t newest = 0;

// Window results: [channel][point]
Cplx window[3][16];

// Acquisition chunk
int acq_mode = 0;
int acq_nbeats = 0;
Cplx acq_coef[16];
std::vector<Cplx> acq_x;
struct AcqBeat {
  int count;
  int last;
  Cplx sum[4];
};
std::vector<AcqBeat> acq_beats;

int16_t sat16(int32_t value) { return value == -32768 ? -32767 : static_cast<int16_t>(value); }

Cplx unpack_word(uint32_t word) {
  return Cplx{static_cast<int16_t>(word & 0xffff), static_cast<int16_t>(word >> 16)};
}

Cplx mul(Cplx a, Cplx b) { return Cplx{a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re}; }

int64_t full_index(uint32_t low) {
  int64_t base = (newest & ~int64_t(0xffffffff)) | low;
  if (base - newest > (int64_t(1) << 31)) base -= int64_t(1) << 32;
  if (newest - base > (int64_t(1) << 31)) base += int64_t(1) << 32;
  return base;
}

}  // namespace

extern "C" {

void cm_reset_all() {
  for (auto& history : channel) history.clear();
  newest = 0;
}

void cm_tpl_write(int slot, int tap, int data) {
  uint32_t word = static_cast<uint32_t>(data);
  int16_t re = sat16(static_cast<int16_t>(word & 0xffff));
  int16_t im = sat16(static_cast<int16_t>(word >> 16));
  templates[slot][tap] = (static_cast<uint32_t>(static_cast<uint16_t>(im)) << 16) |
                         static_cast<uint16_t>(re);
}

int cm_tpl_read(int slot, int tap) { return static_cast<int>(templates[slot][tap]); }

// Words are {re[31:16], im[15:0]} as in bg_cplx16_t
void cm_bb(long long m, int word0, int word1, int word2) {
  int words[3] = {word0, word1, word2};
  for (int c = 0; c < 3; c++) {
    uint32_t w = static_cast<uint32_t>(words[c]);
    channel[c][m] = Cplx{static_cast<int16_t>(w >> 16), static_cast<int16_t>(w & 0xffff)};
  }
  newest = m;
}

// The testbench's stand-in canceller XORs each sample with the cancelled station's taps
// k = index mod 64 and k + 1 and with the channel c: re ^= tap_k.re ^ tap_k1.im ^ c,
// im ^= tap_k.im ^ tap_k1.re
Cplx cancelled(Cplx sample, int index, int cslot, int chan) {
  int k = index & 63;
  Cplx t0 = unpack_word(templates[cslot][k]);
  Cplx t1 = k == 63 ? Cplx{0, 0} : unpack_word(templates[cslot][k + 1]);
  int16_t re = static_cast<int16_t>(sample.re) ^ static_cast<int16_t>(t0.re) ^
               static_cast<int16_t>(t1.im) ^ static_cast<int16_t>(chan);
  int16_t im = static_cast<int16_t>(sample.im) ^ static_cast<int16_t>(t0.im) ^
               static_cast<int16_t>(t1.re);
  return Cplx{re, im};
}

// Correlates the first chans channels; returns 0 when a needed sample was never written
int cm_window(int chans, int slot, int neg, int m0_low, int ntaps, int cancel, int cslot) {
  int nt = (ntaps == 0 || ntaps > 64) ? 64 : ntaps;
  int64_t m0 = full_index(static_cast<uint32_t>(m0_low));
  Cplx g[64];
  for (int j = 0; j < nt; j++) {
    Cplx h = unpack_word(templates[slot][j]);
    g[j] = neg ? Cplx{-h.re, -h.im} : h;
  }
  for (int c = 0; c < 3; c++) {
    for (int d = 0; d < 16; d++) window[c][d] = Cplx{0, 0};
  }
  for (int c = 0; c < chans; c++) {
    std::map<int64_t, Cplx>& history = channel[c];
    for (int d = 0; d < 16; d++) {
      Cplx acc{0, 0};
      for (int j = 0; j < nt; j++) {
        auto it = history.find(m0 + d + j);
        if (it == history.end()) return 0;
        Cplx s = it->second;
        if (cancel) s = cancelled(s, d + j, cslot, c);
        Cplx p = mul(s, g[j]);
        acc.re += p.re;
        acc.im += p.im;
      }
      window[c][d] = acc;
    }
  }
  return 1;
}

long long cm_win(int chan, int point, int part) {
  return part ? window[chan][point].im : window[chan][point].re;
}

void cm_acq_begin(int mode, int nbeats) {
  acq_mode = mode;
  acq_nbeats = nbeats;
  acq_x.clear();
  acq_beats.clear();
}

void cm_acq_coef(int k, int word) { acq_coef[k] = unpack_word(static_cast<uint32_t>(word)); }

void cm_acq_smp(int word) { acq_x.push_back(unpack_word(static_cast<uint32_t>(word))); }

// Builds the response beats of the chunk and returns their number
int cm_acq_finish() {
  int taps = acq_mode == 0 ? 16 : acq_mode == 1 ? 8 : 4;
  int per_beat = 16 / taps;
  int fill = taps / per_beat;
  acq_beats.clear();
  for (int b = fill; b < acq_nbeats; b++) {
    AcqBeat beat{per_beat, b == acq_nbeats - 1, {}};
    for (int q = 0; q < 4; q++) beat.sum[q] = Cplx{0, 0};
    for (int q = 0; q < per_beat; q++) {
      int n = per_beat * (b - fill) + q;
      Cplx acc{0, 0};
      for (int k = 0; k < taps; k++) {
        Cplx p = mul(acq_x[n + k], acq_coef[k]);
        acc.re += p.re;
        acc.im += p.im;
      }
      beat.sum[q] = acc;
    }
    acq_beats.push_back(beat);
  }
  if (acq_nbeats <= fill) {
    AcqBeat beat{0, 1, {}};
    for (int q = 0; q < 4; q++) beat.sum[q] = Cplx{0, 0};
    acq_beats.push_back(beat);
  }
  return static_cast<int>(acq_beats.size());
}

int cm_acq_count(int beat) { return acq_beats[beat].count; }
int cm_acq_last(int beat) { return acq_beats[beat].last; }
long long cm_acq_sum(int beat, int q, int part) {
  return part ? acq_beats[beat].sum[q].im : acq_beats[beat].sum[q].re;
}

}  // extern "C"
