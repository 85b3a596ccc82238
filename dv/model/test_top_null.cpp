// The three-channel chain through the whole model: the E input changes nothing at the regression
// settings, and nulling removes a strong interferer seen on all three channels

#include <cmath>
#include <random>
#include <string>
#include <vector>

#include "bg_model.h"
#include "bg_model_units.h"
#include "test_check.h"

namespace {

const double kPi = 3.14159265358979323846;

double envelope(double t) {
  if (t <= 0) return 0;
  const double u = t / 65.0;
  return u * u * std::exp(2.0 * (1.0 - u));
}

struct Run {
  bool e_input = false;    // drive adc_e with the station and noise
  bool null = false;       // NULL_MODE RUN and the slot's NULL bit
  double interferer = 0;   // RMS of the common interferer
  uint32_t weight2 = 0;
  bool e_notch = false;    // a frozen notch on the E channel alone
  int groups = 40;
};

struct Out {
  std::vector<BgRecord> recs;
  std::vector<BgGroup> groups;
  std::vector<uint32_t> regs;  // status words of slot 0 and the global counters
  uint32_t slot_u[7] = {};
  uint32_t null_status = 0, pub_count = 0, fallback_count = 0, e_phase_delay = 0;
  size_t errors = 0;
};

const uint16_t kRegs[] = {0x028, 0x02C, 0x030, 0x200, 0x208, 0x21C, 0x2000, 0x2004, 0x2008, 0x200C, 0x2010, 0x2014};

Out run(const Run& c) {
  const unsigned npulses = 8, spacing = 1000, track_pt = 30;
  const uint32_t gri = 10000, gri_frac = 0x40000000;
  const uint16_t code_a = 0x00AC, code_b = 0x0006;
  const double g0 = 5000.3;
  // station and interferer directions over loop A, loop B and E
  const double a[3] = {1.0, 0.6, -0.5}, d[3] = {0.4, -1.0, 0.7};

  BgModel m(BgConfig::full());
  Out o;
  m.on_group([&o](const BgGroup& g) { o.groups.push_back(g); });
  m.reg_write(0x010, 3);
  m.reg_write(0x308, 10);
  m.reg_write(0x30C, 1);
  if (c.null) m.reg_write(0x900, 1);
  if (c.e_notch) {
    m.reg_write(0x600, 1);
    m.reg_write(0xA40, 0x147BFF53u);  // E channel notch 0 frozen at 80 kHz
  }
  for (unsigned j = 0; j < 64; j++)
    m.reg_write(uint16_t(0x4000 + 4 * j), uint16_t(int16_t(std::lround(32767.0 * envelope(4.0 * j)))));
  const double st = g0 + 1.3;
  const uint64_t si = uint64_t(std::floor(st));
  uint32_t w[16] = {};
  w[0] = 1 | (c.null ? 8u : 0u) | (npulses << 16);
  w[1] = uint32_t(si);
  w[3] = uint32_t(std::lround((st - double(si)) * 4294967296.0) & 0xFFFFFFFF);
  w[4] = gri;
  w[5] = gri_frac;
  w[6] = spacing;
  w[7] = code_a | (uint32_t(code_b) << 16);
  w[8] = track_pt | (64u << 8);
  w[9] = 32767;
  w[11] = 0x7C9E0140;
  w[12] = 0x00118080;  // lock at the first measured group, never unlock
  w[13] = 4 | (1u << 4) | (8u << 5) | (10u << 10) | (4000u << 16);
  w[14] = 2000;
  for (unsigned k = 0; k < 16; k++) m.reg_write(uint16_t(0x1000 + 4 * k), w[k]);
  m.reg_write(0x3000, c.weight2);
  m.reg_write(0x1800, 1);

  std::mt19937_64 rng(5);
  std::normal_distribution<double> noise(0.0, 30.0), common(0.0, 1.0);
  const double g = gri + gri_frac / 4294967296.0;
  const uint64_t nsamples = uint64_t(g0 + g * c.groups);
  for (uint64_t n = 0; n < nsamples; n++) {
    double s = 0;
    const long k = long(std::floor((double(n) - g0 + 400) / g));
    if (k >= 0) {
      const double gk = g0 + g * double(k);
      for (unsigned p = 0; p < npulses; p++) {
        const double tp = gk + double(p) * spacing;
        const double tau = double(n) - (tp - track_pt) - 0.5;
        if (tau <= 0 || tau > 400) continue;
        const bool neg = (((k & 1) ? code_b : code_a) >> p) & 1;
        s += (neg ? -1.0 : 1.0) * 8000 * envelope(tau) * std::cos(2 * kPi * (double(n) - tp) / 10.0);
      }
    }
    const double i = c.interferer * common(rng);
    int16_t x[3];
    for (int l = 0; l < 3; l++) x[l] = int16_t(std::lround(a[l] * s + d[l] * i + noise(rng)));
    m.adc_sample(x[0], x[1], c.e_input ? x[2] : int16_t(0));
  }
  for (const auto& r : m.records()) o.recs.push_back(r);
  for (uint16_t r : kRegs) o.regs.push_back(m.reg_read(r));
  for (unsigned k = 0; k < 7; k++) o.slot_u[k] = m.reg_read(uint16_t(0x2400 + 4 * k));
  o.null_status = m.reg_read(0x918);
  o.pub_count = m.reg_read(0x92C);
  o.fallback_count = m.reg_read(0x928);
  o.e_phase_delay = m.reg_read(0xAF0);
  o.errors = m.errors().size();
  return o;
}

// the nulling, E notch, WEIGHT2 and weight status registers in both builds
void registers(Checker& ck) {
  BgModel m(BgConfig::full());
  uint32_t d = 0;
  const bool resets = m.reg_read(0x900) == 0 && m.reg_read(0x904) == 0x20C && m.reg_read(0x908) == 0x1008 &&
                      m.reg_read(0x90C) == 4 && m.reg_read(0x910) == 128 && m.reg_read(0x914) == 0x81900000u &&
                      m.reg_read(0x918) == 0 && m.reg_read(0x91C) == 0 && m.reg_read(0x940) == 0 &&
                      m.reg_read(0x974) == 0;
  ck.expect(resets, "nulling registers at reset, snapshot zero");
  ck.expect(m.reg_write(0x900, 2) == 0 && m.reg_write(0x900, 3) == 2 && m.reg_read(0x900) == 2,
            "NULL_MODE: a write of 3 is refused and changes nothing");
  ck.expect(m.reg_write(0x904, 0x0F07) == 2 && m.reg_write(0x904, 0x0F11) == 2 && m.reg_read(0x904) == 0x20C &&
                m.reg_write(0x904, 0xFFFFFF10u) == 0 && m.reg_read(0x904) == 0xF10,
            "NULL_BLOCK: B outside 8 to 16 refused, fields kept");
  ck.expect(m.reg_write(0x908, 0xFFFFFFFFu) == 0 && m.reg_read(0x908) == 0x3F0F && m.reg_write(0x90C, 0xFF) == 0 &&
                m.reg_read(0x90C) == 15 && m.reg_write(0x910, 0xFFFFFFFFu) == 0 && m.reg_read(0x910) == 0x1FFFF &&
                m.reg_write(0x914, 0xFFFFFFFFu) == 0 && m.reg_read(0x914) == 0x8FFFFFFFu,
            "NULL_LOAD, NULL_AVG, NULL_MIN and NULL_GATE fields");
  bool unmapped = true;
  for (uint16_t addr : {0x934, 0x938, 0x93C, 0x964, 0x968, 0x96C, 0x988, 0x9FC, 0xA00, 0xAF4, 0xAFC, 0x3080, 0x30FC})
    unmapped = unmapped && m.reg_read(addr, &d) == 2 && m.reg_write(addr, 1) == 2;
  ck.expect(unmapped, "unmapped offsets of the nulling block, the E notch page and WEIGHT2 return SLVERR");
  ck.expect(m.reg_write(0x608, 3) == 0 && m.reg_read(0x608) == 1 && m.reg_write(0xA48, 0xFFFFFFFFu) == 0 &&
                m.reg_read(0xA48) == 0xFFFFFF73u && m.reg_read(0x0648) == 0,
            "NOTCH_LINK and NOTCH_CFG[2][1], apart from the loops' words");
  ck.expect(m.reg_write(0x307C, 0x80017FFFu) == 0 && m.reg_read(0x307C) == 0x80017FFFu && m.reg_read(0x3000) == 0,
            "WEIGHT2 of slot 31 holds all 32 bits");
  ck.expect(m.reg_read(0x2400, &d) == 0 && d == 0 && m.reg_read(0x241C, &d) == 2 && m.reg_write(0x2404, 5) == 0 &&
                m.reg_read(0x2418) == 0,
            "weight status zero before a group, word 7 unmapped, writes ignored");
  ck.expect((m.reg_read(0x008) & 8) != 0, "BUILD bit 3 in the default build");

  // a block end and the snapshot
  m.reg_write(0x904, 0x0008);  // B = 8, A = 0
  m.reg_write(0x910, 16);
  m.reg_write(0x010, 1);
  // B = 8 takes effect at the first block end, m = 4095, of the reset setting
  for (int n = 0; n < 4 * (4096 + 600); n++) m.adc_sample(int16_t(3000 * std::cos(2 * kPi * 0.098 * n)), int16_t(n % 77), int16_t(-n % 50));
  const uint32_t pubs = m.reg_read(0x92C), last = m.reg_read(0x91C);
  ck.expect(pubs >= 2 && (m.reg_read(0x918) & 3) == 1 && m.reg_read(0x940) == 0, "identity published in OFF, no snapshot yet");
  m.reg_write(0x930, 0);
  ck.expect(m.reg_read(0x970) == (16384u | (16384u << 16)) && m.reg_read(0x974) == (16384u | 0x10000u) &&
                m.reg_read(0x984) == last && int32_t(m.reg_read(0x940)) > 0,
            "NULL_SNAP copies the identity marker, its m_last and a positive R diagonal");
  m.reg_write(0x92C, 0);
  ck.expect(m.reg_read(0x92C) == 0, "a write clears NULL_PUB_COUNT");

  // without the E channel every one of these reads zero and takes writes with OKAY
  BgModel r(BgConfig::reduced());
  bool zero = (r.reg_read(0x008) & 8) == 0;
  for (uint16_t addr : {0x900, 0x904, 0x908, 0x910, 0x608, 0xA40, 0xA04, 0xAF0, 0x3000, 0x2400, 0x2418})
    zero = zero && r.reg_write(addr, 3) == 0 && r.reg_read(addr, &d) == 0 && d == 0;
  // offsets the nulling block does not list are unmapped in both builds
  for (uint16_t addr : {0x934, 0x988})
    zero = zero && r.reg_write(addr, 3) == 2 && r.reg_read(addr, &d) == 2 && m.reg_read(addr, &d) == 2;
  r.reg_write(0x1000, 0x0008000Fu);
  zero = zero && r.reg_read(0x1000) == 0x0008000Fu;
  ck.expect(zero, "reduced build: nulling, E notch, WEIGHT2 and weight status read zero, CTRL[3] kept as written");
}

double mean_snr(const std::vector<BgRecord>& r, size_t from) {
  double s = 0;
  size_t n = 0;
  for (size_t i = from; i < r.size(); i++, n++) s += r[i].snr() / 256.0;
  return n ? s / double(n) : -1e9;
}

}  // namespace

int main() {
  Checker ck("model_top_null");
  registers(ck);

  // regression settings: the E input, whatever it carries, leaves every record and register alike
  Run base;
  Out zero = run(base);
  base.e_input = true;
  Out with_e = run(base);
  bool same = zero.recs.size() == with_e.recs.size() && zero.recs.size() > 30;
  for (size_t i = 0; same && i < zero.recs.size(); i++)
    for (int b = 0; b < 4; b++) same = same && zero.recs[i].beat[b] == with_e.recs[i].beat[b];
  ck.expect(same, "records equal with and without the E input (" + std::to_string(zero.recs.size()) + ")");
  ck.expect(zero.regs == with_e.regs, "slot status and counters equal with and without the E input");
  bool no_flags = true;
  for (const auto& r : with_e.recs) no_flags = no_flags && !(r.flags() & (BgRecord::kAdaptive | BgRecord::kFallback));
  ck.expect(no_flags && with_e.slot_u[0] == 32767 && with_e.slot_u[6] == 0 && (with_e.null_status & 3) == 1,
            "no nulling flags, programmed weights in SLOT_U, identity published");

  // a notch on the E channel alone: it reports its delay, and the records keep no notch-active flag
  // and stay equal, since the E channel's weight is zero
  base.e_notch = true;
  Out e_notch = run(base);
  bool notch_same = e_notch.recs.size() == zero.recs.size();
  for (size_t i = 0; notch_same && i < zero.recs.size(); i++)
    for (int b = 0; b < 4; b++) notch_same = notch_same && zero.recs[i].beat[b] == e_notch.recs[i].beat[b];
  ck.expect(notch_same && int32_t(e_notch.e_phase_delay) != 0,
            "a notch on the E channel alone reports its delay and leaves every record alike");

  // a common interferer 30 dB above the pulses' noise, with and without nulling
  Run jam;
  jam.e_input = true;
  jam.interferer = 3000;
  Out plain = run(jam);
  jam.null = true;
  Out nulled = run(jam);
  size_t first_adaptive = nulled.recs.size();
  for (size_t i = 0; i < nulled.recs.size(); i++)
    if (nulled.recs[i].flags() & BgRecord::kAdaptive) {
      first_adaptive = i;
      break;
    }
  bool stays = first_adaptive + 10 < nulled.recs.size();
  for (size_t i = first_adaptive; stays && i < nulled.recs.size(); i++)
    stays = (nulled.recs[i].flags() & BgRecord::kAdaptive) && !(nulled.recs[i].flags() & BgRecord::kFallback);
  ck.expect(stays, "adaptive weights from record " + std::to_string(first_adaptive) + " on, without a fallback");
  // steered from the first matrix, locked after record 0, so the signature is full (K 4 at reset) after
  // records 1 to 16 and record 17 switches to the measured source
  std::vector<size_t> switches;
  for (size_t i = 0; i < nulled.recs.size(); i++)
    if (nulled.recs[i].flags() & BgRecord::kSigSwitch) switches.push_back(i);
  ck.expect(first_adaptive < 5 && switches.size() == 1 && switches[0] == 17,
            "steered from record " + std::to_string(first_adaptive) + ", one switch at record 17 (" +
                std::to_string(switches.size()) + " switches, the first at " +
                std::to_string(switches.empty() ? 0 : switches[0]) + ")");
  ck.expect(nulled.fallback_count == 0, "no group falls back, and NULL_FALLBACK_COUNT is 0");
  ck.expect(nulled.pub_count > 10 && (nulled.null_status & 3) == 0, "matrices published, not identity");
  const BgGroup& last = nulled.groups.back();
  ck.expect(last.hdr.adaptive && nulled.slot_u[0] == uint32_t(last.nullu.u_re[0]) &&
                nulled.slot_u[5] == uint32_t(last.nullu.u_im[2]) && nulled.slot_u[6] == 1,
            "SLOT_U and SLOT_NULL hold the last group's weights");
  // the station is in R (no gate), so the weights steered on loop A alone take part of it too; the
  // gain is judged once the measured weights have settled the SNR filter
  const size_t settled = 25;
  const double snr_plain = mean_snr(plain.recs, settled), snr_null = mean_snr(nulled.recs, settled);
  printf("  mean SNR over records %zu on: %.1f dB programmed, %.1f dB adaptive\n", settled, snr_plain, snr_null);
  ck.expect(snr_null > snr_plain + 15.0, "nulling gains at least 15 dB of SNR");
  ck.expect(zero.errors + with_e.errors + e_notch.errors + plain.errors + nulled.errors == 0, "no model errors");
  return ck.finish();
}
