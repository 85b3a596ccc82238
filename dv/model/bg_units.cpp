// Interface-level formulas and small unit entry points of the reference model

#include <cstdio>
#include <sstream>

#include "bg_model.h"

// Slot phase reference

uint32_t bg_phase_ref(uint64_t t_int, uint32_t t_frac) {
  uint64_t num = ((t_int % 10) << 32) | t_frac;
  uint64_t q = num / 10;  // truncated, below 2^32
  return uint32_t(0u - uint32_t(q));
}

// Window placement

BgWindow bg_window_place(uint64_t g_int, uint32_t g_frac, unsigned pulse, unsigned spacing,
                         unsigned track_pt, unsigned fe_delay_q4) {
  // t0 = G + p * SPACING - TRACK_PT, then + FE_DELAY_Q4 / 16, all in 64.32
  unsigned __int128 t = ((unsigned __int128)g_int << 32) | g_frac;
  t += (unsigned __int128)(uint64_t(pulse) * spacing) << 32;
  t -= (unsigned __int128)track_pt << 32;
  t += (unsigned __int128)fe_delay_q4 << 28;
  // u = t / 4: integer part t_int >> 2, 32 fraction bits truncated
  uint64_t u_int = uint64_t(t >> 34);
  uint32_t u_frac = uint32_t(t >> 2);
  BgWindow w;
  w.m0 = u_int - 8;
  w.sub = u_frac;
  return w;
}

// Correlator delay points of one window and one loop

std::array<BgCplx64, 16> bg_corr_window(const BgCplx16* s, const BgCplx16* h, unsigned ntaps,
                                        bool code_neg) {
  std::array<BgCplx64, 16> c{};
  if (ntaps == 0) ntaps = 64;
  for (unsigned d = 0; d < 16; d++) {
    int64_t re = 0, im = 0;
    for (unsigned j = 0; j < ntaps; j++) {
      int64_t hr = h[j].re, hi = h[j].im;
      if (hr == -32768) hr = -32767;
      if (hi == -32768) hi = -32767;
      if (code_neg) {
        hr = -hr;
        hi = -hi;
      }
      int64_t sr = s[d + j].re, si = s[d + j].im;
      re += sr * hr - si * hi;
      im += sr * hi + si * hr;
    }
    c[d].re = re;
    c[d].im = im;
  }
  return c;
}

// Library divider

BgDivResult bg_div(uint64_t num, uint64_t den, unsigned num_w, unsigned den_w, unsigned quo_w,
                   unsigned frac_w) {
  BgDivResult r;
  auto mask = [](unsigned w) -> unsigned __int128 {
    return w >= 128 ? ~(unsigned __int128)0 : (((unsigned __int128)1 << w) - 1);
  };
  unsigned __int128 n = (unsigned __int128)(num & (uint64_t)mask(num_w)) << frac_w;
  unsigned __int128 d = den & (uint64_t)mask(den_w);
  if (d == 0) {
    r.div_zero = true;
    r.quo = (uint64_t)mask(quo_w);
    r.rem = 0;
    return r;
  }
  unsigned __int128 q = n / d;
  if (q > mask(quo_w)) {
    r.overflow = true;
    r.quo = (uint64_t)mask(quo_w);
    r.rem = 0;
    return r;
  }
  r.quo = (uint64_t)q;
  r.rem = (uint64_t)(n - q * d);
  return r;
}

// Time and record printing

std::string BgTime::str() const {
  char b[80];
  snprintf(b, sizeof b, "%llu s %u ns %u/2^32", (unsigned long long)sec, ns, frac);
  return b;
}

std::string BgRecord::str() const {
  char b[400];
  if (type() == 0x01) {
    snprintf(b, sizeof b,
             "group slot %u %c seq %u flags 0x%03x blanked %u lost %u time %u s %u ns ctoa %d etoa %d "
             "ecd %d cycle %d acc %u snr %d start_lo 0x%04x",
             slot(), parity_b() ? 'B' : 'A', seq(), flags(), blanked(), lost(), time_sec(), time_ns(),
             ctoa(), etoa(), ecd(), cycle(), accumulated(), snr(), start_lo());
  } else {
    snprintf(b, sizeof b, "type 0x%02x %016llx %016llx %016llx %016llx", type(),
             (unsigned long long)beat[0], (unsigned long long)beat[1], (unsigned long long)beat[2],
             (unsigned long long)beat[3]);
  }
  return b;
}

std::string BgRecord::diff(const BgRecord& dut) const {
  std::ostringstream o;
  auto f = [&](const char* name, long long want, long long got) {
    if (want != got) o << name << " want " << want << " got " << got << "; ";
  };
  f("type", type(), dut.type());
  f("slot", slot(), dut.slot());
  f("parity", parity_b(), dut.parity_b());
  f("seq", seq(), dut.seq());
  f("flags", flags(), dut.flags());
  f("blanked", blanked(), dut.blanked());
  f("lost", lost(), dut.lost());
  f("beat0[15:14]", (beat[0] >> 14) & 3, (dut.beat[0] >> 14) & 3);
  f("beat0[55:53]", (beat[0] >> 53) & 7, (dut.beat[0] >> 53) & 7);
  f("beat0[63:61]", (beat[0] >> 61) & 7, (dut.beat[0] >> 61) & 7);
  f("time_ns", time_ns(), dut.time_ns());
  f("time_sec", time_sec(), dut.time_sec());
  f("ctoa", ctoa(), dut.ctoa());
  f("etoa", etoa(), dut.etoa());
  f("ecd", ecd(), dut.ecd());
  f("cycle", cycle(), dut.cycle());
  f("accumulated", accumulated(), dut.accumulated());
  f("beat3[31:29]", (beat[3] >> 29) & 7, (dut.beat[3] >> 29) & 7);
  f("snr", snr(), dut.snr());
  f("start_lo", start_lo(), dut.start_lo());
  if (o.str().empty() && *this != dut) o << "raw beats differ";
  return o.str();
}
