// Cross-rate model against hand-worked cases of the interface specification

#include <string>

#include "bg_model.h"
#include "test_check.h"

namespace {

// a group sequence outside the re-measure groups (seq mod 16 of 0 or 1)
constexpr uint16_t kSeq = 2;

void words(uint32_t w[16], bool en, unsigned station, unsigned npulses, uint32_t code, unsigned ratio,
           bool allowed, unsigned gain, bool restart = false) {
  for (int k = 0; k < 16; k++) w[k] = 0;
  w[0] = (en ? 1u : 0u) | (restart ? 2u : 0u) | (station << 8) | (npulses << 16);
  w[7] = code;
  w[15] = ratio | (allowed ? 0x100u : 0u) | (gain << 16);
}

void set_amp(BgXrate& x, unsigned slot, int32_t r0, int32_t i0, int32_t r1, int32_t i1) {
  int32_t re[2] = {r0, r1}, im[2] = {i0, i1};
  x.amp(slot, re, im);
}

}  // namespace

int main() {
  Checker ck("model_xrate");
  uint32_t w[16];

  // span: m0 1000, 64 taps, guard 0: lo = 4000 - 55 = 3945, hi = 4 * 1078 + 3 - 55 = 4260
  {
    BgXrate x(true);
    words(w, true, 1, 1, 0, 16, false, 0);
    x.commit(0, w);
    words(w, true, 2, 1, 0, 16, false, 0);
    x.commit(1, w);
    set_amp(x, 0, 100, 0, 0, 0);
    set_amp(x, 1, 1000, 0, 0, 0);
    auto hit = [&](uint32_t f, uint32_t l, unsigned guard, unsigned nt) {
      BgXrate y = x;
      y.set_glb(guard, false);
      y.interval(1, f, l);
      return y.decide(0, false, kSeq, 1000, nt).blank;
    };
    ck.expect(hit(3000, 3945, 0, 64) && !hit(3000, 3944, 0, 64), "interval ending at lo overlaps, one before does not");
    ck.expect(hit(4260, 4500, 0, 64) && !hit(4261, 4500, 0, 64), "interval starting at hi overlaps, one after does not");
    ck.expect(hit(3000, 3925, 20, 64) && !hit(3000, 3924, 20, 64), "guard 20 widens lo to 3925");
    ck.expect(hit(4280, 4500, 20, 64) && !hit(4281, 4500, 20, 64), "guard 20 widens hi to 4280");
    // 16 taps: hi = 4 * (1000 + 30) + 3 - 55 = 4068; 0 and 100 mean 64
    ck.expect(hit(4068, 4500, 0, 16) && !hit(4069, 4500, 0, 16), "16 taps: hi 4068");
    ck.expect(hit(4260, 4500, 0, 0) && !hit(4261, 4500, 0, 0) && hit(4260, 4500, 0, 100), "0 and 100 taps act as 64");
    // wrap of the sample index: window near 2^32 and an interval just past it
    {
      BgXrate y = x;
      y.interval(1, 5, 260);
      // m0 = 2^30 - 10: lo = 2^32 - 40 - 55, hi = 2^32 + 4 * 68 + 3 - 55 (mod 2^32) = 220
      ck.expect(y.decide(0, false, kSeq, (1u << 30) - 10, 64).blank, "overlap across the 2^32 wrap");
    }
  }

  // ratio: RATIO 48 blanks when 256 P(y) > 2304 P(x)
  {
    BgXrate x(true);
    words(w, true, 1, 1, 0, 48, false, 0);
    x.commit(0, w);
    words(w, true, 2, 1, 0, 0, false, 0);
    x.commit(1, w);
    set_amp(x, 0, 100, 0, 0, 0);  // P(x) = 10,000
    x.interval(1, 4000, 4255);
    set_amp(x, 1, 300, 0, 0, 0);  // P(y) = 90,000: equality, not above
    ck.expect(!x.decide(0, false, kSeq, 1000, 64).blank, "exactly nine times the power (three times the RMS) does not blank");
    set_amp(x, 1, 300, 1, 0, 0);  // 90,001
    ck.expect(x.decide(0, false, kSeq, 1000, 64).blank, "one above blanks");
    set_amp(x, 1, 0, 0, 212, 212);  // 89,888 on loop 1
    ck.expect(!x.decide(0, false, kSeq, 1000, 64).blank, "power sums both loops");
    // ratio 0: any measured interferer counts, an unmeasured one never
    words(w, true, 1, 1, 0, 0, false, 0);
    x.commit(0, w);
    set_amp(x, 1, 1, 0, 0, 0);
    ck.expect(x.decide(0, false, kSeq, 1000, 64).blank, "ratio 0: P(y) 1 blanks");
    x.token(1, true);
    ck.expect(!x.decide(0, false, kSeq, 1000, 64).blank && x.power(1) == 0, "start token clears the power");
  }

  // cancel request: offset, amplitude, code bits counted over the intervals
  {
    BgXrate x(true);
    x.set_glb(0, true);
    words(w, true, 1, 1, 0, 16, true, 0);
    x.commit(0, w);
    set_amp(x, 0, 10, 0, 0, 0);  // the window's slot is measured: P(x) = 100
    // slot 5: 3 pulses, A code 0b101, B code 0b010, gain 1024
    words(w, true, 7, 3, 0x00020005, 16, false, 1024);
    x.commit(5, w);
    set_amp(x, 5, 3001, -2000, 7, -7);
    ck.expect(x.cancel_amp(5, 0, 0).re == 1501 && x.cancel_amp(5, 0, 0).im == -1000 && x.cancel_amp(5, 0, 1).re == 4 &&
                  x.cancel_amp(5, 0, 1).im == -3,
              "cancel amplitude floor((a * 1024 + 1024) / 2048)");
    // intervals p0..p2 of A, then p0..p2 of B
    const bool want_code[6] = {true, false, true, false, true, false};
    bool codes_ok = true, offs_ok = true;
    for (int k = 0; k < 6; k++) {
      uint32_t f = 1980 + 1000 * k;
      x.interval(5, f, f + 255);
      uint32_t m0 = 490 + 250 * k;
      BgXrateDecision d = x.decide(0, false, kSeq, m0, 64);
      if (!d.cancel.en || d.blank || d.cancel.slot != 5) codes_ok = false;
      if (d.cancel.code_neg != want_code[k]) codes_ok = false;
      // tap 0 at floor((16 * 1980 + 880) / 64) = 508, so the offset is 18 for every pulse
      if (d.cancel.offset != 18) offs_ok = false;
      if (d.cancel.amp[0].re != 1501 || d.cancel.amp[1].im != -3) offs_ok = false;
    }
    ck.expect(codes_ok, "code bits follow pulses and parity (A 1,0,1 then B 0,1,0)");
    ck.expect(offs_ok, "offset 18 and the cancel amplitudes");
    // negative offset: interferer tap 0 before the window's first sample
    {
      BgXrate y = x;
      y.interval(5, 1000, 1255);
      BgXrateDecision d = y.decide(0, false, kSeq, 260, 64);
      // floor((16000 + 880) / 64) = 263 -> 3; then m0 270 -> -7
      BgXrateDecision d2 = y.decide(0, false, kSeq, 270, 64);
      ck.expect(d.cancel.offset == 3 && d2.cancel.offset == -7, "offsets 3 and -7");
    }
    // both pulses of one station overlap: two interferers blank
    {
      BgXrate y(true);
      y.set_glb(0, true);
      words(w, true, 1, 1, 0, 16, true, 0);
      y.commit(0, w);
      set_amp(y, 0, 10, 0, 0, 0);
      words(w, true, 7, 2, 0, 16, false, 1024);
      y.commit(5, w);
      set_amp(y, 5, 3000, 0, 0, 0);
      y.interval(5, 3900, 4155);
      y.interval(5, 4200, 4455);
      BgXrateDecision d = y.decide(0, false, kSeq, 1000, 64);
      ck.expect(d.blank && !d.cancel.en && d.interferers == 2, "two pulses of one station blank");
    }
    // second station
    {
      BgXrate y = x;
      words(w, true, 9, 1, 0, 16, false, 0);
      y.commit(6, w);
      set_amp(y, 6, 3000, 0, 0, 0);
      y.interval(6, 6900, 7000);
      BgXrateDecision d = y.decide(0, false, kSeq, 1740, 64);
      ck.expect(d.blank && !d.cancel.en, "a second station blanks instead of cancelling");
      // same station id as the window's slot: never an interferer
      words(w, true, 1, 1, 0, 16, false, 0);
      y.commit(6, w);
      ck.expect(y.decide(0, false, kSeq, 1740, 64).cancel.en, "same station id is ignored");
    }
    // cancel not allowed, cancel disabled
    {
      BgXrate y = x;
      words(w, true, 1, 1, 0, 16, false, 0);
      y.commit(0, w);
      BgXrateDecision d = y.decide(0, false, kSeq, 1740, 64);
      ck.expect(d.blank && !d.cancel.en, "CANCEL_ALLOWED 0 blanks");
      BgXrate z = x;
      z.set_glb(0, false);
      ck.expect(z.decide(0, false, kSeq, 1740, 64).blank, "CANCEL_EN 0 blanks");
      BgXrate r(false);
      r.set_glb(0, true);
      words(w, true, 1, 1, 0, 16, true, 0);
      r.commit(0, w);
      set_amp(r, 0, 10, 0, 0, 0);
      words(w, true, 7, 3, 0, 16, false, 1024);
      r.commit(5, w);
      set_amp(r, 5, 3000, 0, 0, 0);
      r.interval(5, 6980, 7235);
      BgXrateDecision rd = r.decide(0, false, kSeq, 1740, 64);
      ck.expect(rd.blank && !rd.cancel.en && r.cancel_amp(5, 0, 0).re == 0, "reduced build: blank, gain kept 0");
    }
    // source disabled after its interval, then enabled again
    {
      BgXrate y = x;
      words(w, false, 7, 3, 0x00020005, 16, false, 1024);
      y.commit(5, w);
      ck.expect(y.decide(0, false, kSeq, 1740, 64).blank, "source disabled since the interval: blank");
      words(w, true, 7, 3, 0x00020005, 16, false, 1024);
      y.commit(5, w);
      ck.expect(y.decide(0, false, kSeq, 1740, 64).blank, "enabled again: the old interval still blanks");
      // the same place again: the old (disabled) and the new interval are two interferers
      BgXrate z = y;
      z.interval(5, 6980, 7235);
      ck.expect(z.decide(0, false, kSeq, 1740, 64).blank, "old and new interval at one place: blank");
      y.interval(5, 7980, 8235);
      BgXrateDecision d = y.decide(0, false, kSeq, 1990, 64);
      // the enabling commit restarted the count: pulse 0 of A, bit 0 of 0b101
      ck.expect(!d.blank && d.cancel.en && d.cancel.code_neg, "new interval cancels, count restarted");
    }
  }

  // four intervals kept: a window still sees an interval three pulses back, not four
  {
    BgXrate x(true);
    words(w, true, 1, 1, 0, 16, false, 0);
    x.commit(0, w);
    words(w, true, 2, 8, 0, 16, false, 0);
    x.commit(1, w);
    set_amp(x, 0, 10, 0, 0, 0);
    set_amp(x, 1, 1000, 0, 0, 0);
    x.interval(1, 4000, 4255);  // overlaps the window of m0 1000
    for (int k = 1; k <= 3; k++) x.interval(1, 4000 + 1000 * k, 4255 + 1000 * k);
    ck.expect(x.decide(0, false, kSeq, 1000, 64).blank, "three newer intervals: the old one is still kept");
    x.interval(1, 8000, 8255);
    ck.expect(!x.decide(0, false, kSeq, 1000, 64).blank, "the fourth newer interval replaces it");
  }

  // cancel limit RATIO_CANCEL (2^-3): cancel while 64 P(y) <= RATIO_CANCEL^2 P(x), blank above
  {
    auto decide_rc = [&](unsigned rc) {
      BgXrate x(true);
      x.set_glb(0, true);
      words(w, true, 1, 1, 0, 16, true, 0);
      w[15] |= rc << 9;
      x.commit(0, w);
      words(w, true, 2, 1, 0, 16, false, 1024);
      x.commit(1, w);
      set_amp(x, 0, 100, 0, 0, 0);   // P(x) = 10,000
      set_amp(x, 1, 300, 0, 0, 0);    // P(y) = 90,000
      x.interval(1, 4000, 4255);
      return x.decide(0, false, kSeq, 1000, 64);
    };
    // 64 x 90,000 = 5,760,000 = 24^2 x 10,000
    BgXrateDecision at = decide_rc(24), below = decide_rc(23), none = decide_rc(0);
    ck.expect(at.cancel.en && !at.blank, "RATIO_CANCEL 24 (3.0): at the limit, cancel");
    ck.expect(below.blank && !below.cancel.en, "RATIO_CANCEL 23: above the limit, blank");
    ck.expect(none.cancel.en, "RATIO_CANCEL 0: no limit");
  }

  // expiry of a far-past interval
  {
    BgXrate x(true);
    words(w, true, 1, 1, 0, 16, false, 0);
    x.commit(0, w);
    words(w, true, 2, 1, 0, 16, false, 0);
    x.commit(1, w);
    set_amp(x, 0, 10, 0, 0, 0);
    set_amp(x, 1, 1000, 0, 0, 0);
    x.interval(1, 100, 355);
    ck.expect(x.decide(0, false, kSeq, 20, 64).blank, "the interval overlaps a window at its place");
    // a window 2^24 + 1 after the interval's last drops it; a later wrap cannot match it
    uint32_t lo_m0 = (355 + (1u << 24) + 1 + 55) / 4 + 1;
    ck.expect(!x.decide(0, false, kSeq, lo_m0, 64).blank, "far-past interval does not overlap");
    ck.expect(!x.decide(0, false, kSeq, 20, 64).blank, "and is dropped for good");
  }

  // Held stations: a window of a slot without a power passes and its overlapping slots join W; an
  // amplitude beat moves W into H; a slot in H(x) is tested at min(RATIO, 16); P(y) 0 is never an
  // interferer; blanked windows add nothing to W, cancelled ones do; a start token empties both sets
  {
    BgXrate x(true);
    words(w, true, 1, 1, 0, 48, false, 0);
    x.commit(0, w);
    words(w, true, 2, 1, 0, 48, false, 0);
    x.commit(1, w);
    words(w, false, 3, 1, 0, 48, false, 0);  // never enabled: its interval still overlaps
    x.commit(2, w);
    words(w, true, 1, 1, 0, 48, false, 0);  // slot 0's own station id
    x.commit(3, w);
    x.interval(1, 4000, 4255);
    x.interval(2, 4100, 4355);
    x.interval(3, 4000, 4255);
    x.interval(0, 3990, 4245);
    // every amplitude of y follows a passing window of y over x's pulse, so that H_0(y) holds x
    auto amp_y = [&](BgXrate& t, int32_t re, int32_t im) {
      t.decide(1, false, kSeq, 1000, 64);
      set_amp(t, 1, re, im, 0, 0);
    };
    amp_y(x, 1000, 0);  // U_0(y) = 1,000,000
    // P(x) 0: no change, whatever the interferer's power
    BgXrateDecision d = x.decide(0, false, kSeq, 1000, 64);
    ck.expect(!d.blank && !d.cancel.en, "a window of a slot with P 0 passes a measured interferer");
    ck.expect(x.pending(0) == 0x6 && x.held(0, 0) == 0,
              "its overlapping slots of other stations join W, enabled, measured or not");
    // the first amplitude takes W as H: P(x) 250,000, a quarter of P(y), held
    set_amp(x, 0, 500, 0, 0, 0);
    ck.expect(x.held(0, 0) == 0x6 && x.pending(0) == 0 && x.held(1, 0) == 0xD, "the amplitude beat moves W into H and empties W");
    d = x.decide(0, false, kSeq, 1000, 64);
    ck.expect(d.blank, "held: P(y) 4 times P(x) blanks at ratio 1 although RATIO 48 asks for 9 times");
    ck.expect(x.pending(0) == 0, "a blanked window adds nothing to W");
    // equality at ratio 1: 256 P(y) = 256 P(x) is not above
    amp_y(x, 500, 0);
    ck.expect(!x.decide(0, false, kSeq, 1000, 64).blank, "held: equal powers do not blank");
    amp_y(x, 500, 1);
    ck.expect(x.decide(0, false, kSeq, 1000, 64).blank, "held: one above blanks");
    // a power from free windows: H empty, RATIO 48 applies as set
    {
      BgXrate y = x;
      y.token(0, true);
      ck.expect(y.power(0) == 0 && y.held(0, 0) == 0 && y.pending(0) == 0, "a start token empties P, H and W");
      set_amp(y, 0, 500, 0, 0, 0);
      set_amp(y, 1, 1000, 0, 0, 0);
      ck.expect(y.held(0, 0) == 0 && !y.decide(0, false, kSeq, 1000, 64).blank, "not held: 4 times the power passes at RATIO 48");
      set_amp(y, 1, 1500, 0, 0, 0);  // 2,250,000, exactly 9 times
      ck.expect(!y.decide(0, false, kSeq, 1000, 64).blank, "not held: exactly 9 times passes");
      set_amp(y, 1, 1500, 1, 0, 0);
      ck.expect(y.decide(0, false, kSeq, 1000, 64).blank, "not held: one above blanks");
    }
    // the event of y's beat 62,500 against P(x) 250,000 turns the order; RATIO takes no part in it
    {
      BgXrate y = x;
      words(w, true, 1, 1, 0, 8, false, 0);
      y.commit(0, w);
      amp_y(y, 250, 0);
      ck.expect(y.order(0, 1) == BgXrate::Order::kOwnLouder && y.order(1, 0) == BgXrate::Order::kOtherLouder,
                "y's beat meets P(x) of the same span: x is the louder");
      ck.expect(y.held(0, 0) == 0x6 && !y.decide(0, false, kSeq, 1000, 64).blank, "ordered, RATIO 8: x passes");
      // a power written without an event leaves the order as it was
      BgXrate::Power pw = y.power_state(1);
      pw.u[0] = 62501;
      y.set_power_state(1, pw);
      ck.expect(!y.decide(0, false, kSeq, 1000, 64).blank, "ordered: U(y) above a quarter of P(x) still passes");
    }
    // P(y) 0 is never an interferer, even at RATIO 0
    {
      BgXrate y = x;
      words(w, true, 1, 1, 0, 0, false, 0);
      y.commit(0, w);
      y.token(1, true);
      ck.expect(!y.decide(0, false, kSeq, 1000, 64).blank, "P(y) 0 does not blank at RATIO 0");
    }
    // a plain token empties W and keeps P, C and H
    {
      BgXrate y = x;
      set_amp(y, 1, 1, 0, 0, 0);
      y.decide(0, false, kSeq, 1000, 64);
      const uint64_t p = y.power(0);
      const BgCplx16 c = y.cancel_amp(0, 0, 0);
      ck.expect(y.pending(0) == 0x6, "W filled by an unblanked window");
      y.token(0, false);
      ck.expect(y.pending(0) == 0 && y.held(0, 0) == 0x6 && y.power(0) == p && y.cancel_amp(0, 0, 0) == c,
                "a plain token empties W and keeps P, C and H");
      y.token(1, false);
      ck.expect(y.power(1) == 1, "a plain token of another slot leaves this one alone");
    }
    // a start token of y removes the order
    {
      BgXrate y = x;
      ck.expect(y.order(0, 1) == BgXrate::Order::kOtherLouder, "the last event names y the louder");
      y.token(1, true);
      ck.expect(y.order(0, 1) == BgXrate::Order::kNone && y.order(1, 0) == BgXrate::Order::kNone,
                "a start token of y removes the order");
    }
    // W starts again only from unblanked windows after the beat; a start token drops it. x's beat
    // takes W {y, 2} of its last passing window and meets U_0(y) 250,001 again; y's next beat comes
    // without a window, so its empty W removes the order of (x, y)
    {
      BgXrate y = x;
      set_amp(y, 0, 500, 0, 0, 0);
      ck.expect(y.pending(0) == 0 && y.held(0, 0) == 0x6 && y.order(0, 1) == BgXrate::Order::kOtherLouder,
                "x's beat with y in W keeps y the louder");
      set_amp(y, 1, 1, 0, 0, 0);
      ck.expect(y.held(1, 0) == 0 && y.order(0, 1) == BgXrate::Order::kNone && y.order(1, 0) == BgXrate::Order::kNone,
                "y's beat with W empty removes the order of (x, y)");
      ck.expect(!y.decide(0, false, kSeq, 1000, 64).blank && y.pending(0) == 0x6,
                "without the order P(y) 1 passes, and the window adds its slots to W");
      y.token(0, true);
      ck.expect(y.pending(0) == 0 && y.held(0, 0) == 0, "the start token drops W and H");
    }
  }

  // Tables per group parity: a beat takes the parity of the slot's last unblanked window (kept
  // over tokens), writes U, H and C of that parity and leaves the other parity's alone
  {
    BgXrate x(true);
    words(w, true, 1, 1, 0, 48, false, 1024);
    x.commit(0, w);
    words(w, true, 2, 1, 0, 48, false, 1024);
    x.commit(1, w);
    x.interval(1, 4000, 4255);
    ck.expect(!x.decide(0, true, kSeq, 1000, 64).blank && x.pending(0) == 0x2, "parity 1 window without a power passes");
    x.token(0, false);
    set_amp(x, 0, 500, 0, 0, 0);
    ck.expect(x.measured(0, 1) == 250000 && x.measured(0, 0) == 0 && x.held(0, 1) == 0 && x.power(0) == 250000,
              "beat after a token: parity of the last unblanked window, W emptied by the token");
    ck.expect(x.cancel_amp(0, 1, 0).re == 250 && x.cancel_amp(0, 0, 0).re == 0, "cancel amplitude of parity 1 only");
    x.decide(0, false, kSeq, 1000, 64);
    set_amp(x, 0, 300, 0, 0, 0);
    ck.expect(x.measured(0, 0) == 90000 && x.measured(0, 1) == 250000 && x.held(0, 0) == 0x2 && x.power(0) == 90000,
              "parity 0 beat writes U_0 and H_0, U_1 kept");
    x.token(0, true);
    ck.expect(x.measured(0, 0) == 0 && x.measured(0, 1) == 0 && x.power(0) == 0 && x.cancel_amp(0, 1, 0).re == 0,
              "start token clears every table");
  }

  // Relations. X and Y on one GRI with one pulse: X's window of parity p holds Y's pulse of parity
  // p. Powers of an in-phase group (parity 0) and an out-of-phase group (parity 1), as the two
  // stations measure them in each other's windows; Y is the stronger station in both relations,
  // while X's in-phase power lies above Y's out-of-phase power.
  {
    const uint64_t ux0 = 817714394, ux1 = 225374505, uy0 = 1390525254, uy1 = 773750466;
    BgXrate base(true);
    words(w, true, 1, 1, 0, 48, false, 0);
    base.commit(0, w);
    words(w, true, 2, 1, 0, 48, false, 0);
    base.commit(1, w);
    // U as a beat would give it: the parity comes from a passing window of that parity
    auto put = [&](BgXrate& t, unsigned s, unsigned q, uint64_t u, uint32_t held) {
      BgXrate::Power pw = t.power_state(s);
      pw.u[q] = u;
      pw.held[q] = held;
      pw.arrived[q] = true;
      t.set_power_state(s, pw);
    };
    // intervals: Y's parity 0 pulse at 4000, parity 1 at 6000; X's parity 0 at 3945, parity 1 at 5945
    base.interval(1, 4000, 4255);
    base.interval(1, 6000, 6255);
    base.interval(0, 3945, 4200);
    base.interval(0, 5945, 6200);
    BgXrate base16 = base;
    words(w, true, 1, 1, 0, 16, false, 0);
    base16.commit(0, w);
    words(w, true, 2, 1, 0, 16, false, 0);
    base16.commit(1, w);
    // Y's window of parity 0 has m0 1014 (span 4001 to 4316), parity 1 m0 1514. Clean tables at
    // RATIO 16: each relation compares its own two powers
    {
      BgXrate t = base16;
      put(t, 0, 0, ux0, 0x0);
      put(t, 1, 0, uy0, 0x0);
      put(t, 1, 1, uy1, 0x0);
      ck.expect(t.decide(0, true, kSeq, 1500, 64).blank, "X parity 1 with U_1(X) 0: r2 (U_0 of both) blanks");
      ck.expect(t.decide(0, false, kSeq, 1000, 64).blank, "X parity 0: r1 blanks");
      ck.expect(!t.decide(1, true, kSeq, 1514, 64).blank && !t.decide(1, false, kSeq, 1014, 64).blank,
                "Y is never blanked, its U_1 below X's U_0 notwithstanding");
      put(t, 0, 1, ux1, 0x0);
      ck.expect(t.decide(0, true, kSeq, 1500, 64).blank && t.decide(0, false, kSeq, 1000, 64).blank, "both relations complete");
      ck.expect(!t.decide(1, true, kSeq, 1514, 64).blank && !t.decide(1, false, kSeq, 1014, 64).blank, "Y passes in both");
    }
    // opposite parity alignment: X's parity 0 window holds Y's parity 1 pulse. r1 = (0, 1) compares
    // U_0(X) 817.7 M with U_1(Y) 773.8 M and fails, r2 = (1, 0) compares U_1(X) with U_0(Y) and holds
    {
      BgXrate t = base16;
      put(t, 0, 0, ux0, 0x0);
      put(t, 0, 1, ux1, 0x0);
      put(t, 1, 0, uy0, 0x0);
      put(t, 1, 1, uy1, 0x0);
      ck.expect(t.decide(0, false, kSeq, 1500, 64).blank, "r1 fails, r2 holds: blank");
      BgXrate u = base16;
      put(u, 0, 0, ux0, 0x0);
      put(u, 1, 0, uy0, 0x0);
      put(u, 1, 1, uy1, 0x0);
      ck.expect(!u.decide(0, false, kSeq, 1500, 64).blank, "r1 complete and fails, r2 incomplete: pass");
    }
    // the same powers in held tables and no order: a held relation never holds, both pass
    {
      BgXrate t = base;
      put(t, 0, 0, ux0, 0x2);
      put(t, 0, 1, ux1, 0x2);
      put(t, 1, 0, uy0, 0x1);
      put(t, 1, 1, uy1, 0x1);
      ck.expect(!t.decide(0, false, kSeq, 1000, 64).blank && !t.decide(0, true, kSeq, 1500, 64).blank &&
                    !t.decide(0, false, kSeq, 1500, 64).blank,
                "held, no order: X passes in every relation");
      ck.expect(!t.decide(1, false, kSeq, 1014, 64).blank && !t.decide(1, true, kSeq, 1514, 64).blank,
                "held, no order: Y passes");
      words(w, true, 1, 1, 0, 0, false, 0);
      t.commit(0, w);
      ck.expect(!t.decide(0, false, kSeq, 1000, 64).blank, "held, no order: RATIO 0 passes too");
    }
    // r3: neither relation complete, the only powers there are compared
    {
      BgXrate t = base16;
      put(t, 0, 1, 1000, 0x0);
      put(t, 1, 1, 1001, 0x0);
      // X's parity 0 window over Y's parity 0 pulse: r1 (0, 0) is incomplete, r2 (1, 1) complete
      ck.expect(t.decide(0, false, kSeq, 1000, 64).blank, "r2 complete: clean, one above blanks");
      BgXrate u = base16;
      put(u, 0, 1, 1000, 0x0);
      put(u, 1, 0, 1001, 0x0);
      ck.expect(u.decide(0, false, kSeq, 1000, 64).blank, "r3 (1, 0): clean, one above blanks");
      put(u, 1, 0, 1000, 0x0);
      ck.expect(!u.decide(0, false, kSeq, 1000, 64).blank, "r3 at equality passes");
      put(u, 1, 0, 1001, 0x1);
      put(u, 0, 1, 1000, 0x2);
      ck.expect(!u.decide(0, false, kSeq, 1000, 64).blank, "r3 held, no order: passes");
      BgXrate v = base16;
      put(v, 0, 1, 1000, 0x0);
      ck.expect(!v.decide(0, false, kSeq, 1000, 64).blank, "y without a measured power is no interferer");
      BgXrate z = base16;
      put(z, 1, 0, 1000000, 0x0);
      ck.expect(!z.decide(0, false, kSeq, 1000, 64).blank && z.pending(0) == 0x2, "x without a measured power passes");
    }
    // held, clean and mixed relations: RATIO 48 applies to a clean one and to a mixed one, in which
    // exactly one held set names the other slot, and a held one never holds
    {
      BgXrate t = base;
      put(t, 0, 0, 1000, 0x0);
      put(t, 1, 0, 9000, 0x0);
      ck.expect(!t.decide(0, false, kSeq, 1000, 64).blank, "clean: 9 times passes at RATIO 48");
      put(t, 1, 0, 9001, 0x0);
      ck.expect(t.decide(0, false, kSeq, 1000, 64).blank, "clean: one above blanks");
      ck.expect(t.decide(0, false, kSeq, 1000, 64).blank && t.decide(0, false, 1, 1000, 64).blank,
                "clean: one above blanks in a re-measure group too");
      put(t, 1, 0, 1001, 0x1);
      ck.expect(!t.decide(0, false, kSeq, 1000, 64).blank, "mixed (y holds x, x clean): one above x passes, no cap");
      put(t, 1, 0, 9000, 0x1);
      ck.expect(!t.decide(0, false, kSeq, 1000, 64).blank, "mixed (y holds x): 9 times passes at RATIO 48");
      put(t, 1, 0, 9001, 0x1);
      ck.expect(t.decide(0, false, kSeq, 1000, 64).blank, "mixed (y holds x): one above blanks");
      put(t, 0, 0, 1000, 0x2);
      put(t, 1, 0, 1001, 0x0);
      ck.expect(!t.decide(0, false, kSeq, 1000, 64).blank, "mixed (x holds y, y clean): one above x passes");
      put(t, 1, 0, 9000, 0x0);
      ck.expect(!t.decide(0, false, kSeq, 1000, 64).blank, "mixed (x holds y): 9 times passes");
      put(t, 1, 0, 9001, 0x0);
      ck.expect(t.decide(0, false, kSeq, 1000, 64).blank, "mixed (x holds y): one above blanks");
      // RATIO 255: the cap of 16 only where both held sets name the other slot
      {
        BgXrate u = t;
        words(w, true, 1, 1, 0, 255, false, 0);
        u.commit(0, w);
        put(u, 1, 0, 100000, 0x0);
        ck.expect(!u.decide(0, false, kSeq, 1000, 64).blank, "mixed at RATIO 255: 100 times passes");
        // 256 U(y) > 65,025 x 1,000 from U(y) 254,004 on
        put(u, 1, 0, 254003, 0x0);
        ck.expect(!u.decide(0, false, kSeq, 1000, 64).blank, "mixed at RATIO 255: 254,003 passes");
        put(u, 1, 0, 254004, 0x0);
        ck.expect(u.decide(0, false, kSeq, 1000, 64).blank, "mixed at RATIO 255: 254,004 blanks");
        put(u, 1, 0, 100000, 0x1);
        ck.expect(!u.decide(0, false, kSeq, 1000, 64).blank, "held at RATIO 255, no order: no cap of 16, passes");
      }
      put(t, 1, 0, 1000000, 0x1);
      ck.expect(!t.decide(0, false, kSeq, 1000, 64).blank, "held, no order: 1,000 times passes");
      // a mixed r1 and a held r2: r2 decides
      put(t, 0, 1, 1000, 0x2);
      put(t, 1, 1, 1001, 0x1);
      put(t, 1, 0, 5000, 0x0);
      ck.expect(!t.decide(0, false, kSeq, 1000, 64).blank, "r1 mixed below RATIO, r2 held one above: pass");
      put(t, 1, 1, 1000, 0x1);
      ck.expect(!t.decide(0, false, kSeq, 1000, 64).blank, "r1 mixed below RATIO, r2 held at equality: pass");
      put(t, 1, 0, 9001, 0x0);
      ck.expect(t.decide(0, false, kSeq, 1000, 64).blank, "r1 mixed above RATIO, r2 held failing: blank");
    }
  }

  // y's parity is that of its most recent interval over the window
  {
    BgXrate x(true);
    words(w, true, 1, 1, 0, 48, false, 0);
    x.commit(0, w);
    words(w, true, 2, 1, 0, 48, false, 0);
    x.commit(1, w);
    BgXrate::Power px;
    px.u[0] = 10000;
    x.set_power_state(0, px);
    BgXrate::Power py;
    py.u[0] = 10;       // parity 0: no interferer
    py.u[1] = 1000000;  // parity 1: an interferer at RATIO 48
    x.set_power_state(1, py);
    BgXrate a = x;
    a.interval(1, 3990, 4245);  // parity 0
    a.interval(1, 4000, 4255);  // parity 1
    BgXrateDecision d = a.decide(0, false, kSeq, 1000, 64);
    ck.expect(d.blank && d.interferers == 2, "newest overlap of parity 1: both intervals count");
    BgXrate b = x;
    b.interval(1, 100, 355);    // parity 0, far away
    b.interval(1, 3990, 4245);  // parity 1
    b.interval(1, 4000, 4255);  // parity 0
    d = b.decide(0, false, kSeq, 1000, 64);
    ck.expect(!d.blank && d.interferers == 0, "newest overlap of parity 0: no interferer");
  }

  // Cancelled windows: the beat of their group writes V and S, keeps U and H. A held relation
  // without a cancelled power of x against y is within the limit, later ones weigh U(y) against
  // that cancelled power; a clean relation takes the plain limit on U(x)
  {
    BgXrate x(true);
    x.set_glb(0, true);
    words(w, true, 1, 1, 0, 48, true, 0);
    w[15] |= 100u << 9;  // RATIO_CANCEL 12.5
    x.commit(0, w);
    words(w, true, 2, 1, 0, 48, false, 1024);
    x.commit(1, w);
    x.interval(1, 4000, 4255);
    x.interval(0, 3990, 4245);
    auto amp_y = [&](BgXrate& t, int32_t re, int32_t im) {
      t.decide(1, false, kSeq, 1000, 64);
      set_amp(t, 1, re, im, 0, 0);
    };
    amp_y(x, 1250, 0);  // U_0(y) 1,562,500, H_0(y) {x}
    BgXrateDecision d = x.decide(0, false, kSeq, 1000, 64);
    ck.expect(!d.blank && !d.cancel.en && x.pending(0) == 0x2, "x without a measured power: neither, y joins W");
    set_amp(x, 0, 100, 0, 0, 0);  // U_0(x) 10,000, H_0 {y}: 156.25 times below U_0(y)
    d = x.decide(0, false, kSeq, 1000, 64);
    ck.expect(d.cancel.en && !d.blank && x.pending(0) == 0x2, "held, no cancelled power yet: cancel");
    ck.expect(d.cancel.amp[0].re == 625, "cancel amplitude C_0(y)");
    {
      BgXrate t = x;
      amp_y(t, 20000, 0);
      ck.expect(t.decide(0, false, kSeq, 1000, 64).cancel.en, "held, no cancelled power yet: cancel at any ratio");
    }
    set_amp(x, 0, 3, 0, 0, 0);  // the cancelled group's power
    ck.expect(x.cancelled(0, 0) == 9 && x.cancel_source(0, 0) == 1 && x.measured(0, 0) == 10000 &&
                  x.held(0, 0) == 0x2 && x.power(0) == 9,
              "a cancelled group writes V and S and keeps U and H");
    // held limit: 49 x 1,562,500 = 76,562,500 > 100^2 x 9: blank
    d = x.decide(0, false, kSeq, 1000, 64);
    ck.expect(d.blank && !d.cancel.en, "held limit: U(y) 1,562,500 against V 9 blanks");
    // V at the limit: 49 x 1,562,500 = 76,562,500 <= 100^2 x 7,657 = 76,570,000, and
    // 100^2 x 7,656 = 76,560,000 is below it
    {
      BgXrate t = x;
      BgXrate::Power pw = t.power_state(0);
      pw.v[0] = 7657;
      t.set_power_state(0, pw);
      ck.expect(t.decide(0, false, kSeq, 1000, 64).cancel.en, "V 7,657: within the held limit");
      pw.v[0] = 7656;
      t.set_power_state(0, pw);
      ck.expect(t.decide(0, false, kSeq, 1000, 64).blank, "V 7,656: beyond it");
      // re-measure groups (seq mod 16 of 0 or 1) cancel although the held limit refuses
      for (const uint16_t seq : {15, 16, 17, 18, 0xFFFF, 0, 1, 2, 0x1230, 0x123F}) {
        BgXrate r = t;
        const bool remeasure = (seq & 15) < 2;
        d = r.decide(0, false, seq, 1000, 64);
        ck.expect(d.cancel.en == remeasure && d.blank == !remeasure && d.cancel.slot == (remeasure ? 1u : 0u),
                  "V 7,656 at seq " + std::to_string(seq) + (remeasure ? ": re-measure group cancels" : ": blanks"));
        if (remeasure) {
          // the re-measure group's beat writes a fresh V, and the next group decides on it
          set_amp(r, 0, 100, 0, 0, 0);
          ck.expect(r.cancelled(0, 0) == 10000 && r.cancel_source(0, 0) == 1 && r.measured(0, 0) == 10000,
                    "re-measure beat writes V " + std::to_string(seq));
          ck.expect(r.decide(0, false, kSeq, 1000, 64).cancel.en, "V 10,000 after the re-measure group: within");
        }
      }
      // the held limit takes U_0(y) and V, never U(x): with V 7,656 the edge is U(y) 1,562,448
      // (49 x 1,562,448 = 76,559,952 <= 76,560,000 < 49 x 1,562,449), whatever U_0(x)
      {
        BgXrate r = t;
        BgXrate::Power rx = r.power_state(0), ry = r.power_state(1);
        ry.u[0] = 1562448;
        r.set_power_state(1, ry);
        ck.expect(r.decide(0, false, kSeq, 1000, 64).cancel.en, "V 7,656, U(y) 1,562,448: within");
        ry.u[0] = 1562449;
        r.set_power_state(1, ry);
        ck.expect(r.decide(0, false, kSeq, 1000, 64).blank, "V 7,656, U(y) 1,562,449: beyond");
        rx.u[0] = 4000000000u;
        r.set_power_state(0, rx);
        ck.expect(r.decide(0, false, kSeq, 1000, 64).blank, "U(x) 4e9 does not lift the held limit");
        rx.u[0] = 1;
        ry.u[0] = 1562448;
        r.set_power_state(0, rx);
        r.set_power_state(1, ry);
        ck.expect(r.decide(0, false, kSeq, 1000, 64).cancel.en, "U(x) 1 does not tighten it");
      }
      pw.src[0] = 5;
      t.set_power_state(0, pw);
      ck.expect(t.decide(0, false, kSeq, 1000, 64).cancel.en, "V from another source: held, within");
      // x clean and y held: a mixed relation, tested at RATIO and under the plain limit
      // 64 U(y) <= RATIO_CANCEL^2 U(x), whatever V and S, at its edge and one above
      pw.src[0] = 1;
      pw.held[0] = 0;
      t.set_power_state(0, pw);
      BgXrate::Power qy = t.power_state(1);
      {
        BgXrate m = t;
        ck.expect(m.decide(0, false, kSeq, 1000, 64).cancel.en, "mixed: 64 x 1,562,500 = 100^2 x 10,000 cancels");
        BgXrate::Power my = qy;
        my.u[0] = 1562501;
        m.set_power_state(1, my);
        d = m.decide(0, false, kSeq, 1000, 64);
        ck.expect(d.blank && !d.cancel.en, "mixed: one above blanks");
        d = m.decide(0, false, 16, 1000, 64);
        ck.expect(d.blank && !d.cancel.en, "mixed: one above blanks in a re-measure group too");
      }
      // both clean: the same plain limit
      qy.held[0] = 0;
      t.set_power_state(1, qy);
      ck.expect(t.decide(0, false, kSeq, 1000, 64).cancel.en, "clean: 64 x 1,562,500 = 100^2 x 10,000 cancels");
      qy.u[0] = 1562501;
      t.set_power_state(1, qy);
      ck.expect(t.decide(0, false, kSeq, 1000, 64).blank, "clean: one above blanks");
      // x holds y and y is clean: mixed, the plain limit although V and S of y are there
      qy.u[0] = 1562500;
      t.set_power_state(1, qy);
      pw.held[0] = 0x2;
      t.set_power_state(0, pw);
      ck.expect(t.decide(0, false, kSeq, 1000, 64).cancel.en, "mixed (x holds y): plain limit, cancels at its edge");
    }
    // y's beat below U(x) in one event orders the pair, and y is no interferer whatever V
    {
      BgXrate t = x;
      words(w, true, 1, 1, 0, 8, true, 0);
      w[15] |= 1u << 9;
      t.commit(0, w);
      amp_y(t, 99, 0);  // U_0(y) 9,801 < U_0(x): an event of both that names x the louder
      d = t.decide(0, false, kSeq, 1000, 64);
      ck.expect(t.order(0, 1) == BgXrate::Order::kOwnLouder && t.order(1, 0) == BgXrate::Order::kOtherLouder &&
                    !d.blank && !d.cancel.en,
                "y's beat below U(x) in one event: y is no interferer");
    }
    // an uncancelled beat of the parity clears V
    {
      BgXrate t = x;
      t.token(0, false);
      t.token(1, true);
      t.decide(0, false, kSeq, 1000, 64);
      set_amp(t, 0, 50, 0, 0, 0);
      ck.expect(t.measured(0, 0) == 2500 && t.cancelled(0, 0) == 0, "uncancelled beat: U written, V cleared");
    }
    // a token drops the pending cancel flag; W's parity stays
    {
      BgXrate t = x;
      words(w, true, 1, 1, 0, 48, true, 0);
      t.commit(0, w);  // RATIO_CANCEL 0
      ck.expect(t.decide(0, false, kSeq, 1000, 64).cancel.en, "cancel without a limit");
      t.token(0, false);
      set_amp(t, 0, 7, 0, 0, 0);
      ck.expect(t.measured(0, 0) == 49 && t.cancelled(0, 0) == 0, "beat after a token: measured, not cancelled");
    }
  }

  // held limit on wide products: U(y) = 4 x 32766^2 (the largest power of a beat that is not
  // clamped), RATIO_CANCEL 127; 49 U(y) = 210,427,708,176 = 127^2 x 13,046,544, so V 3612^2 cancels
  // and one less blanks
  {
    BgXrate x(true);
    x.set_glb(0, true);
    words(w, true, 1, 1, 0, 48, true, 0);
    w[15] |= 127u << 9;
    x.commit(0, w);
    words(w, true, 2, 1, 0, 48, false, 1024);
    x.commit(1, w);
    x.interval(1, 4000, 4255);
    x.interval(0, 3990, 4245);
    x.decide(1, false, kSeq, 1000, 64);
    set_amp(x, 1, 32766, 32766, 32766, 32766);
    x.decide(0, false, kSeq, 1000, 64);
    set_amp(x, 0, 1, 0, 0, 0);
    ck.expect(x.measured(1, 0) == 4294443024u && !x.power_state(1).u_clamped[0] && x.order(0, 1) == BgXrate::Order::kOtherLouder,
              "U_0(y) 4 x 32766^2, not clamped, the louder");
    ck.expect(x.decide(0, false, kSeq, 1000, 64).cancel.en, "held, first cancel: within");
    BgXrate t = x;
    set_amp(t, 0, 3612, 0, 0, 0);
    ck.expect(t.cancelled(0, 0) == 13046544 && t.decide(0, false, kSeq, 1000, 64).cancel.en, "V 13,046,544: cancel");
    BgXrate u = x;
    set_amp(u, 0, 3611, 83, 18, 3);
    ck.expect(u.cancelled(0, 0) == 13046543 && u.decide(0, false, kSeq, 1000, 64).blank, "V 13,046,543: blank");
  }

  // cancel amplitude: in a clean relation the source's last one, in a held relation the one of
  // the interfering pulse's parity, or of the other parity before that one came
  {
    BgXrate x(true);
    x.set_glb(0, true);
    words(w, true, 1, 1, 0, 48, true, 0);
    x.commit(0, w);
    words(w, true, 2, 1, 0, 48, false, 2048);
    x.commit(1, w);
    x.interval(1, 4000, 4255);  // parity 0
    x.interval(1, 6000, 6255);  // parity 1
    x.interval(0, 3990, 4245);
    // an event of both orders the pair (y the louder), then the tables are set by hand
    x.decide(1, false, kSeq, 1000, 64);
    set_amp(x, 1, 1000, 0, 0, 0);  // C_0 1,000, L 0
    x.decide(0, false, kSeq, 1000, 64);
    set_amp(x, 0, 10, 0, 0, 0);
    ck.expect(x.order(0, 1) == BgXrate::Order::kOtherLouder, "the event names y the louder");
    BgXrate::Power px;
    px.u[0] = px.u[1] = 100;
    x.set_power_state(0, px);
    BgXrateDecision d = x.decide(0, true, kSeq, 1500, 64);
    ck.expect(d.cancel.en && d.cancel.amp[0].re == 1000, "clean, parity 1 pulse: the last amplitude C_0");
    BgXrate::Power py = x.power_state(1);
    py.held[0] = 0;
    py.c[1][0].re = 2000;
    py.arrived[1] = true;
    py.u[1] = 4000000;
    py.last = true;
    x.set_power_state(1, py);
    d = x.decide(0, false, kSeq, 1000, 64);
    ck.expect(d.cancel.en && d.cancel.amp[0].re == 2000, "clean, parity 0 pulse: the last amplitude C_1");
    // mixed (only x's held sets name y): the last amplitude, as in a clean relation
    px.held[0] = px.held[1] = 0x2;
    x.set_power_state(0, px);
    d = x.decide(0, false, kSeq, 1000, 64);
    ck.expect(d.cancel.en && d.cancel.amp[0].re == 2000, "mixed, parity 0 pulse: the last amplitude C_1");
    // held: the parity of the pulse
    py.held[0] = py.held[1] = 0x1;
    x.set_power_state(1, py);
    d = x.decide(0, false, kSeq, 1000, 64);
    ck.expect(d.cancel.en && d.cancel.amp[0].re == 1000, "held, parity 0 pulse: C_0");
    d = x.decide(0, true, kSeq, 1500, 64);
    ck.expect(d.cancel.en && d.cancel.amp[0].re == 2000, "held, parity 1 pulse: C_1");
    py.arrived[1] = false;
    py.u[1] = 0;
    x.set_power_state(1, py);
    d = x.decide(0, true, kSeq, 1500, 64);
    ck.expect(d.cancel.en && d.cancel.amp[0].re == 1000, "held, parity 1 pulse before a parity 1 beat: C_0");
  }

  // Order of a pair. At place k slot 0 (X) has its pulse at 3990 + 8000 k and slot 1 (Y) at
  // 4000 + 8000 k, and both windows at m0 1000 + 2000 k span 3945 + 8000 k to 4260 + 8000 k, so
  // each window holds the other station's pulse of its own place only
  using Order = BgXrate::Order;
  auto pair_base = [&](unsigned ratio) {
    BgXrate t(true);
    words(w, true, 1, 1, 0, ratio, false, 0);
    t.commit(0, w);
    words(w, true, 2, 1, 0, ratio, false, 0);
    t.commit(1, w);
    return t;
  };
  auto place = [](BgXrate& t, uint32_t k) {
    t.interval(0, 3990 + 8000 * k, 4245 + 8000 * k);
    t.interval(1, 4000 + 8000 * k, 4255 + 8000 * k);
  };
  // one event at place k: both windows, then the beat of the first slot and that of the other
  auto event = [&](BgXrate& t, uint32_t k, unsigned first, const int32_t (&a)[4], const int32_t (&b)[4]) {
    t.decide(1, k & 1, kSeq, 1000 + 2000 * k, 64);
    t.decide(0, k & 1, kSeq, 1000 + 2000 * k, 64);
    set_amp(t, first, a[0], a[1], a[2], a[3]);
    set_amp(t, 1 - first, b[0], b[1], b[2], b[3]);
  };

  // Held stations on different GRIs: Y's pulse and window drift by 10 and 8 samples a
  // group against X's. Group 0 passes both; X's beat (1,299,600) comes first and finds no power of
  // Y, Y's beat (1,440,000) meets it and names Y the louder. From then on every window of X is
  // blanked and every window of Y passes, although Y's later powers (980,100 and 1,081,600) lie
  // below X's power of group 0, which the old pairs of parities would have compared. Y's later
  // beats meet no power of X: T_0(X) ends at 4260 and Y's span of group k starts at 3945 + 8008 k
  {
    BgXrate t = pair_base(48);
    auto place_drift = [](BgXrate& u, uint32_t k) {
      u.interval(0, 3990 + 8000 * k, 4245 + 8000 * k);
      u.interval(1, 4000 + 8010 * k, 4255 + 8010 * k);
    };
    place_drift(t, 0);
    const BgXrateDecision dy = t.decide(1, false, kSeq, 1000, 64), dx = t.decide(0, false, kSeq, 1000, 64);
    ck.expect(!dy.blank && !dx.blank && t.pending(0) == 0x2 && t.pending(1) == 0x1, "group 0: both pass and hold each other");
    set_amp(t, 0, 1140, 0, 0, 0);
    ck.expect(t.order(0, 1) == Order::kNone, "the first beat of the event finds no power of Y");
    set_amp(t, 1, 1200, 0, 0, 0);
    ck.expect(t.order(0, 1) == Order::kOtherLouder && t.order(1, 0) == Order::kOwnLouder, "the second beat names Y the louder");
    bool x_blanked = true, y_passed = true;
    for (uint32_t k = 1; k <= 7; k++) {
      t.token(0, false);
      t.token(1, false);
      place_drift(t, k);
      x_blanked = x_blanked && t.decide(0, k & 1, kSeq, 1000 + 2000 * k, 64).blank;
      const BgXrateDecision d = t.decide(1, k & 1, kSeq, 1000 + 2002 * k, 64);
      y_passed = y_passed && !d.blank && !d.cancel.en;
      if (k & 1)
        set_amp(t, 1, 990, 0, 0, 0);
      else
        set_amp(t, 1, 1040, 0, 0, 0);
    }
    ck.expect(x_blanked, "groups 1 to 7: every window of X is blanked");
    ck.expect(y_passed, "groups 1 to 7: no window of Y is blanked");
    ck.expect(t.order(0, 1) == Order::kOtherLouder && t.measured(0, 0) == 1299600 && t.measured(0, 1) == 0 &&
                  t.measured(1, 0) == 1081600 && t.measured(1, 1) == 980100,
              "the order stays, X's tables keep group 0");
    // the tables of group 7 of such a pair, with its order: X's U_1 1,022,698,074 above Y's U_1 979,797,767,
    // X's U_0 551,809,285 below Y's U_0 1,081,359,126, all held
    BgXrate::Power px = t.power_state(0), py = t.power_state(1);
    px.u[0] = 551809285;
    px.u[1] = 1022698074;
    px.held[0] = px.held[1] = 0x2;
    py.u[0] = 1081359126;
    py.u[1] = 979797767;
    py.held[0] = py.held[1] = 0x1;
    t.set_power_state(0, px);
    t.set_power_state(1, py);
    t.token(0, false);
    t.token(1, false);
    place_drift(t, 8);
    ck.expect(t.decide(0, false, kSeq, 17000, 64).blank && !t.decide(1, false, kSeq, 17016, 64).blank,
              "group 7's tables, ordered: X blanked, Y passes");
    // the same tables in a pair without an order: both pass until an event orders them
    BgXrate u = pair_base(48);
    u.set_power_state(0, px);
    u.set_power_state(1, py);
    place_drift(u, 8);
    ck.expect(!u.decide(0, false, kSeq, 17000, 64).blank && !u.decide(1, false, kSeq, 17016, 64).blank,
              "group 7's tables, no order: neither blanks the other");
  }

  // a stale power never meets: X's power with two tokens of X since its beat, or a span apart
  {
    for (unsigned tokens = 0; tokens <= 2; tokens++) {
      BgXrate t = pair_base(48);
      place(t, 0);
      t.decide(1, false, kSeq, 1000, 64);
      t.decide(0, false, kSeq, 1000, 64);
      set_amp(t, 0, 1000, 0, 0, 0);
      for (unsigned n = 0; n < tokens; n++) t.token(0, false);
      set_amp(t, 1, 2000, 0, 0, 0);
      ck.expect(t.order(0, 1) == (tokens < 2 ? Order::kOtherLouder : Order::kNone),
                "age " + std::to_string(tokens) + (tokens < 2 ? ": meets" : ": does not meet"));
    }
    // spans meeting in one sample: T_0(X) ends at 4260, Y's window of m0 1079 starts at 4261 - GUARD
    for (unsigned guard = 0; guard <= 1; guard++) {
      BgXrate t = pair_base(48);
      t.interval(0, 3990, 4400);
      t.interval(1, 4000, 4255);
      t.decide(0, false, kSeq, 1000, 64);
      set_amp(t, 0, 1000, 0, 0, 0);
      t.set_glb(guard, false);
      t.decide(1, false, kSeq, 1079, 64);
      ck.expect(t.pending(1) == 0x1, "Y's window of m0 1079 holds X's pulse");
      set_amp(t, 1, 2000, 0, 0, 0);
      ck.expect(t.order(1, 0) == (guard ? Order::kOwnLouder : Order::kNone),
                guard ? "spans sharing sample 4260 meet" : "spans one sample apart do not meet");
    }
    // the other way round: Y's span 4261 - GUARD to 4576 + GUARD first, X's beat over 3945 to 4260
    for (unsigned guard = 0; guard <= 1; guard++) {
      BgXrate t = pair_base(48);
      t.interval(0, 3990, 4400);
      t.interval(1, 4000, 4255);
      t.set_glb(guard, false);
      t.decide(1, false, kSeq, 1079, 64);
      set_amp(t, 1, 2000, 0, 0, 0);
      t.set_glb(0, false);
      t.decide(0, false, kSeq, 1000, 64);
      set_amp(t, 0, 1000, 0, 0, 0);
      ck.expect(t.order(0, 1) == (guard ? Order::kOtherLouder : Order::kNone),
                guard ? "X's span ending on Y's first sample meets" : "X's span ending one sample before Y's does not meet");
    }
    // a group of two windows: T runs from the first window's lo to the last window's hi
    {
      BgXrate t = pair_base(48);
      place(t, 0);
      t.decide(1, false, kSeq, 1000, 64);
      t.decide(0, false, kSeq, 1000, 64);
      t.decide(0, false, kSeq, 1500, 64);
      set_amp(t, 0, 1000, 0, 0, 0);
      ck.expect(t.power_state(0).span_first[0] == 3945 && t.power_state(0).span_last[0] == 6260, "T_0(X) 3945 to 6260");
      set_amp(t, 1, 2000, 0, 0, 0);
      ck.expect(t.order(0, 1) == Order::kOtherLouder, "Y's beat meets the group's first window");
    }
    // a beat of Y in its next group at its next place meets no power of X's blanked group
    BgXrate t = pair_base(48);
    place(t, 0);
    event(t, 0, 1, {1000, 0, 0, 0}, {2000, 0, 0, 0});
    ck.expect(t.order(0, 1) == Order::kOwnLouder, "place 0: X the louder");
    t.token(0, false);
    t.token(1, false);
    place(t, 1);
    ck.expect(!t.decide(0, true, kSeq, 3000, 64).blank && t.decide(1, true, kSeq, 3000, 64).blank, "place 1: Y blanked");
    set_amp(t, 0, 10, 0, 0, 0);
    ck.expect(t.order(0, 1) == Order::kOwnLouder && t.measured(0, 1) == 100, "X's weak beat meets no power of Y: the order stays");
    t.token(1, true);
    ck.expect(t.order(0, 1) == Order::kNone && t.order(1, 0) == Order::kNone, "a start token of Y removes the order");
  }

  // clamp precedence and equal powers; X's beat first, Y's meets it
  {
    struct Case {
      int32_t x[4], y[4];
      Order for_x;
      const char* what;
    };
    const Case cases[] = {
        {{32767, 0, 0, 0}, {20000, 20000, 20000, 20000}, Order::kOwnLouder, "clamped X 1.07e9 louder than Y 1.6e9"},
        {{32767, 0, 0, 0}, {32767, 100, 0, 0}, Order::kOtherLouder, "both clamped: the larger power"},
        {{30000, 30000, 0, 0}, {0, 0, 32767, 0}, Order::kOtherLouder, "clamped Y 1.07e9 louder than X 1.8e9"},
        {{0, -32767, 0, 0}, {0, 0, 0, 32767}, Order::kEven, "both clamped and equal: neither"},
        {{1000, 0, 0, 0}, {0, 0, 0, 1000}, Order::kEven, "equal powers: neither"},
        {{1000, 0, 0, 0}, {0, 0, 0, 1001}, Order::kOtherLouder, "one above: Y"},
        {{1000, 1, 0, 0}, {0, 0, 0, 1000}, Order::kOwnLouder, "one below: X"},
    };
    for (const Case& c : cases) {
      BgXrate t = pair_base(48);
      place(t, 0);
      event(t, 0, 0, c.x, c.y);
      const Order back = c.for_x == Order::kOwnLouder ? Order::kOtherLouder
                         : c.for_x == Order::kOtherLouder ? Order::kOwnLouder
                                                          : Order::kEven;
      ck.expect(t.order(0, 1) == c.for_x && t.order(1, 0) == back, std::string(c.what) + ": order");
      t.token(0, false);
      t.token(1, false);
      place(t, 1);
      const bool bx = t.decide(0, true, kSeq, 3000, 64).blank, by = t.decide(1, true, kSeq, 3000, 64).blank;
      ck.expect(bx == (c.for_x == Order::kOtherLouder) && by == (c.for_x == Order::kOwnLouder),
                std::string(c.what) + ": only the quieter is blanked");
    }
    // K takes the loop parts only: an E part at the clamp marks Z and leaves K 0, so the order
    // follows the powers, from either side; a loop part at the clamp marks both
    for (unsigned first = 0; first < 2; first++) {
      for (unsigned on_loop = 0; on_loop < 2; on_loop++) {
        BgXrate t = pair_base(48);
        words(w, true, 2, 1, 0, 48, false, 2048);
        t.commit(1, w);
        place(t, 0);
        t.decide(1, false, kSeq, 1000, 64);
        t.decide(0, false, kSeq, 1000, 64);
        const int32_t re[3] = {100, on_loop ? -32767 : 0, on_loop ? 0 : 32767}, im[3] = {0, 0, 0};
        if (first == 0) set_amp(t, 0, 30000, 30000, 0, 0);
        t.amp(1, re, im);
        if (first == 1) set_amp(t, 0, 30000, 30000, 0, 0);
        // X 1.8e9 unclamped against Y 10,000 (E clamped) or 1,073,686,289 (loop 1 clamped)
        const BgXrate::Power& py = t.power_state(1);
        const Order want = on_loop ? Order::kOtherLouder : Order::kOwnLouder;
        ck.expect(py.c_clamped[0] && py.u_clamped[0] == (on_loop != 0) && t.order(0, 1) == want,
                  std::string(on_loop ? "loop 1 at -32767" : "E at 32767") + (first ? ", Y first" : ", X first") +
                      (on_loop ? ": K and Z, Y the louder" : ": Z only, X the louder"));
      }
    }
    // X's own loop clamp against Y's E clamp: X clamped and Y not, so X the louder at any powers
    {
      BgXrate t = pair_base(48);
      place(t, 0);
      t.decide(1, false, kSeq, 1000, 64);
      t.decide(0, false, kSeq, 1000, 64);
      const int32_t re[3] = {30000, 30000, 32767}, im[3] = {30000, 30000, 0};
      t.amp(1, re, im);
      const int32_t rx[3] = {0, 0, 0}, ix[3] = {32767, 0, 0};
      t.amp(0, rx, ix);
      ck.expect(t.order(0, 1) == Order::kOwnLouder, "X at the loop clamp 1.07e9 against Y 3.6e9 with E at 32767: X the louder");
    }
    // with an order of equal powers RATIO takes no part: clean tables at RATIO 0 still pass
    {
      BgXrate t = pair_base(0);
      place(t, 0);
      event(t, 0, 0, {1000, 0, 0, 0}, {0, 0, 0, 1000});
      BgXrate::Power px = t.power_state(0), py = t.power_state(1);
      px.held[0] = py.held[0] = 0;
      px.u[0] = 1;
      t.set_power_state(0, px);
      t.set_power_state(1, py);
      ck.expect(!t.decide(0, false, kSeq, 1000, 64).blank, "equal order, clean tables at RATIO 0: pass");
      BgXrate u = pair_base(0);
      u.set_power_state(0, px);
      u.set_power_state(1, py);
      place(u, 0);
      ck.expect(u.decide(0, false, kSeq, 1000, 64).blank, "the same tables without an order blank at RATIO 0");
    }
  }

  // An uncancelled beat of X removes the order of every pair whose other slot is not in its W, and a
  // later crossing orders the pair afresh. Place 0: Y the louder. Group 1: X's window (m0 3000,
  // 11,945 to 12,260) misses Y's pulse at 12,500 and Y's (m0 3125, 12,445 to 12,760) misses X's at
  // 11,990. In the second run X's window of group 1 is cancelled against Z (slot 2, pulse at
  // 12,100, clean U_0 16,000,000 at RATIO 0), and its beat writes V and leaves the order
  for (unsigned cancelled = 0; cancelled < 2; cancelled++) {
    BgXrate t = pair_base(48);
    t.set_glb(0, true);
    words(w, true, 1, 1, 0, cancelled ? 0 : 48, true, 0);
    t.commit(0, w);
    words(w, true, 3, 1, 0, 48, false, 1024);
    t.commit(2, w);
    set_amp(t, 2, 4000, 0, 0, 0);
    place(t, 0);
    event(t, 0, 0, {1000, 0, 0, 0}, {2000, 0, 0, 0});
    ck.expect(t.order(0, 1) == Order::kOtherLouder && t.order(1, 0) == Order::kOwnLouder, "place 0: Y the louder");
    for (unsigned s = 0; s < 3; s++) t.token(s, false);
    t.interval(0, 11990, 12245);
    t.interval(1, 12500, 12755);
    if (cancelled) t.interval(2, 12100, 12355);
    const BgXrateDecision dx = t.decide(0, true, kSeq, 3000, 64);
    ck.expect(!dx.blank && dx.cancel.en == (cancelled != 0) && t.pending(0) == (cancelled ? 0x4u : 0u),
              cancelled ? "group 1: X cancelled against Z, W {Z}" : "group 1: X passes with W empty");
    set_amp(t, 0, 1000, 0, 0, 0);
    if (cancelled) {
      ck.expect(t.cancelled(0, 1) == 1000000 && t.order(0, 1) == Order::kOtherLouder && t.order(1, 0) == Order::kOwnLouder,
                "X's cancelled beat leaves the order of (X, Y)");
      continue;
    }
    ck.expect(t.order(0, 1) == Order::kNone && t.order(1, 0) == Order::kNone,
              "X's beat without Y in W removes the order for both slots");
    ck.expect(!t.decide(1, true, kSeq, 3125, 64).blank && t.pending(1) == 0, "group 1: Y passes with W empty");
    set_amp(t, 1, 2000, 0, 0, 0);
    ck.expect(t.order(0, 1) == Order::kNone, "Y's beat of group 1 forms no order");
    // place 2: the pair crosses again with X now the louder. Without an order X's window takes r1
    // (0, 0), held, and r2 (1, 1), clean and 4 times below RATIO 48, so neither blanks
    for (unsigned s = 0; s < 2; s++) t.token(s, false);
    place(t, 2);
    const bool bx = t.decide(0, false, kSeq, 5000, 64).blank, by = t.decide(1, false, kSeq, 5000, 64).blank;
    ck.expect(!bx && !by, "place 2 without an order: both pass");
    set_amp(t, 0, 3000, 0, 0, 0);
    ck.expect(t.order(0, 1) == Order::kNone, "place 2: X's beat meets no power of this event");
    set_amp(t, 1, 1000, 0, 0, 0);
    ck.expect(t.order(0, 1) == Order::kOwnLouder && t.order(1, 0) == Order::kOtherLouder,
              "place 2: Y's beat orders the pair afresh, X the louder");
    for (unsigned s = 0; s < 2; s++) t.token(s, false);
    place(t, 3);
    ck.expect(!t.decide(0, true, kSeq, 7000, 64).blank && t.decide(1, true, kSeq, 7000, 64).blank,
              "place 3: Y blanked, X passes");
  }

  // the parity of Y's power: L(Y) when Y meets in it, the other parity otherwise. Y's tables hold
  // X in both parities over X's span, with U_0 500 and U_1 2,000; X's beat has power 1,000
  for (unsigned variant = 0; variant < 3; variant++) {
    BgXrate t = pair_base(48);
    place(t, 0);
    t.decide(0, false, kSeq, 1000, 64);
    BgXrate::Power py;
    py.u[0] = 500;
    py.u[1] = 2000;
    py.held[0] = py.held[1] = 0x1;
    py.span_first[0] = py.span_first[1] = 3945;
    py.span_last[0] = py.span_last[1] = 4260;
    py.arrived[0] = py.arrived[1] = true;
    py.last = variant != 0;
    if (variant == 2) py.age[1] = 2;
    t.set_power_state(1, py);
    set_amp(t, 0, 30, 10, 0, 0);
    const Order want = variant == 1 ? Order::kOtherLouder : Order::kOwnLouder;
    const char* what[3] = {"L(Y) 0: U_0 500, X the louder", "L(Y) 1: U_1 2,000, Y the louder",
                           "L(Y) 1 aged out: U_0 500, X the louder"};
    ck.expect(t.measured(0, 0) == 1000 && t.order(0, 1) == want, what[variant]);
  }

  // X's power in Y's tables must hold X: Y's window of 16 taps (m0 1000, 3945 to 4068) misses X's
  // pulse at 4100, X's window (m0 1025, 4045 to 4360) holds Y's pulse at 4000, and the spans meet
  {
    BgXrate t = pair_base(48);
    t.interval(0, 4100, 4355);
    t.interval(1, 4000, 4255);
    t.decide(1, false, kSeq, 1000, 16);
    t.decide(0, false, kSeq, 1025, 64);
    set_amp(t, 1, 2000, 0, 0, 0);
    set_amp(t, 0, 1000, 0, 0, 0);
    ck.expect(t.held(1, 0) == 0 && t.held(0, 0) == 0x2 && t.order(0, 1) == Order::kNone,
              "H_0(Y) without X: X's beat forms no order");
  }

  // a third slot in H_c(Y) takes no part in the order: Z's pulse at 4270 lies in Y's window (m0
  // 1010, 3985 to 4300) and not in X's (3945 to 4260)
  for (unsigned with_z = 0; with_z < 2; with_z++) {
    BgXrate t = pair_base(48);
    words(w, true, 3, 1, 0, 48, false, 0);
    t.commit(2, w);
    place(t, 0);
    if (with_z) t.interval(2, 4270, 4400);
    t.decide(1, false, kSeq, 1010, 64);
    t.decide(0, false, kSeq, 1000, 64);
    set_amp(t, 1, 2000, 0, 0, 0);
    set_amp(t, 0, 1000, 0, 0, 0);
    ck.expect(t.pending(0) == 0 && t.held(0, 0) == 0x2 && t.held(1, 0) == (with_z ? 0x5u : 0x1u) &&
                  t.order(0, 1) == Order::kOtherLouder,
              with_z ? "H_0(Y) {X, Z}: Y the louder" : "H_0(Y) {X}: Y the louder");
  }

  // A relation that is not held also holds when K_qy(y) is 1 and K_qx(x) is 0, at any RATIO. Clean
  // tables of one event each, relation (0, 0): X 1.8e9 (or 1,973,676,289 with loop 0 at the clamp)
  // against Y 1,073,676,289 (loop 0 at the clamp) or 10,000 with E at the clamp
  {
    struct Case {
      unsigned ratio;
      int32_t x0, y0, ye;
      bool held, blank;
      const char* what;
    };
    const Case cases[] = {
        {255, 30000, 32767, 0, false, true, "Y at the loop clamp, X not: blank at RATIO 255"},
        {48, 30000, -32767, 0, false, true, "Y at -32767, X not: blank at RATIO 48"},
        {48, 32767, 32767, 0, false, false, "both at the loop clamp: the ratio alone, passes"},
        {0, 30000, 100, 32767, false, true, "Y's E at the clamp: RATIO 0 blanks"},
        {1, 30000, 100, 32767, false, false, "Y's E at the clamp: K 0, RATIO 1 passes"},
        {255, 30000, 32767, 0, true, false, "held relation with Y at the clamp: never holds, passes"},
    };
    for (const Case& c : cases) {
      BgXrate t(true);
      words(w, true, 1, 1, 0, c.ratio, false, 0);
      t.commit(0, w);
      words(w, true, 2, 1, 0, 48, false, 2048);
      t.commit(1, w);
      set_amp(t, 0, c.x0, 30000, 0, 0);
      const int32_t re[3] = {c.y0, 0, c.ye}, im[3] = {0, 0, 0};
      t.amp(1, re, im);
      if (c.held) {
        BgXrate::Power px = t.power_state(0), py = t.power_state(1);
        px.held[0] = 0x2;
        py.held[0] = 0x1;
        t.set_power_state(0, px);
        t.set_power_state(1, py);
      }
      t.interval(1, 4000, 4255);
      const BgXrateDecision d = t.decide(0, false, kSeq, 1000, 64);
      ck.expect(d.blank == c.blank && d.interferers == (c.blank ? 1u : 0u) && t.order(0, 1) == Order::kNone, c.what);
    }
  }

  // no cancel from a clamped beat: tracking's bound 32767 on any loop or E component, or a cancel
  // amplitude that the clamp changes. X (U 100, clean) against Y at RATIO 0, RATIO_CANCEL 0
  {
    auto clamp_case = [&](unsigned gain, int32_t r0, int32_t e, uint16_t seq) {
      BgXrate t(true);
      t.set_glb(0, true);
      words(w, true, 1, 1, 0, 0, true, 0);
      t.commit(0, w);
      words(w, true, 2, 1, 0, 0, false, gain);
      t.commit(1, w);
      set_amp(t, 0, 10, 0, 0, 0);
      const int32_t re[3] = {r0, 0, e}, im[3] = {0, 0, 0};
      t.amp(1, re, im);
      t.interval(1, 4000, 4255);
      return t.decide(0, false, seq, 1000, 64);
    };
    struct Case {
      unsigned gain;
      int32_t r0, e;
      bool cancel;
      int16_t amp;
      const char* what;
    };
    const Case cases[] = {
        {4096, 16000, 0, true, 32000, "gain 4096, 16,000: C 32,000"},
        {4096, 16384, 0, false, 0, "gain 4096, 16,384: C 32,768 clamped"},
        {2049, 32751, 0, true, 32767, "gain 2049, 32,751: C 32,767 unchanged"},
        {2049, 32752, 0, false, 0, "gain 2049, 32,752: C 32,768 clamped"},
        {2049, -32751, 0, true, -32767, "gain 2049, -32,751: C -32,767 unchanged"},
        {2049, -32752, 0, false, 0, "gain 2049, -32,752: C -32,768 clamped"},
        {2048, 32766, 0, true, 32766, "32,766 on loop 0"},
        {2048, 32767, 0, false, 0, "32,767 on loop 0"},
        {2048, -32767, 0, false, 0, "-32,767 on loop 0"},
        {2048, 100, 32766, true, 100, "E 32,766"},
        {2048, 100, 32767, false, 0, "E 32,767"},
    };
    for (const Case& c : cases) {
      const BgXrateDecision d = clamp_case(c.gain, c.r0, c.e, kSeq);
      ck.expect(d.cancel.en == c.cancel && d.blank == !c.cancel && (!c.cancel || d.cancel.amp[0].re == c.amp),
                std::string(c.what) + (c.cancel ? ": cancel" : ": blank"));
      if (!c.cancel) ck.expect(clamp_case(c.gain, c.r0, c.e, 0).blank, std::string(c.what) + ": blank in a re-measure group");
    }
    // K of the relation's power and Z of the cancel amplitude apart: Y's parity 0 beat sets U_0, its
    // parity 1 beat is the last (L 1), so a clean relation (0, 0) takes K_0 and C_1
    auto split_case = [&](int32_t p0, int32_t p1) {
      BgXrate t(true);
      t.set_glb(0, true);
      words(w, true, 1, 1, 0, 0, true, 0);
      t.commit(0, w);
      words(w, true, 2, 1, 0, 0, false, 2048);
      t.commit(1, w);
      set_amp(t, 0, 10, 0, 0, 0);
      set_amp(t, 1, p0, 0, 0, 0);
      t.decide(1, true, kSeq, 50000, 64);
      set_amp(t, 1, p1, 0, 0, 0);
      t.interval(1, 4000, 4255);
      return t.decide(0, false, kSeq, 1000, 64);
    };
    BgXrateDecision d = split_case(32767, 100);
    ck.expect(d.blank && !d.cancel.en, "clamped U_0 (K), cancel amplitude C_1 not clamped: blank");
    d = split_case(100, 32767);
    ck.expect(d.blank && !d.cancel.en, "U_0 not clamped, clamped C_1 (Z): blank");
    d = split_case(100, 32766);
    ck.expect(d.cancel.en && d.cancel.amp[0].re == 32766, "neither clamped: cancel with C_1");

    // every beat that sets U sets K, to 0 as well, and a cancelled beat leaves it. Y: a clamped
    // beat of parity 0, then one of 100; X: a clamped beat, a window cancelled against Y, a beat
    // of 10 that writes V, then after a token a beat of 10 that writes U
    {
      BgXrate t(true);
      t.set_glb(0, true);
      words(w, true, 1, 1, 0, 0, true, 0);
      t.commit(0, w);
      words(w, true, 2, 1, 0, 0, false, 2048);
      t.commit(1, w);
      set_amp(t, 1, 32767, 0, 0, 0);
      ck.expect(t.power_state(1).u_clamped[0], "Y's clamped beat sets K_0");
      set_amp(t, 1, 100, 0, 0, 0);
      ck.expect(!t.power_state(1).u_clamped[0] && !t.power_state(1).c_clamped[0], "Y's next beat of parity 0 clears K_0 and Z_0");
      set_amp(t, 0, 0, 32767, 0, 0);
      t.interval(1, 4000, 4255);
      d = t.decide(0, false, kSeq, 1000, 64);
      ck.expect(d.cancel.en && d.cancel.amp[0].re == 100, "X clamped, Y not: cancel");
      set_amp(t, 0, 10, 0, 0, 0);
      ck.expect(t.cancelled(0, 0) == 100 && t.measured(0, 0) == 1073676289 && t.power_state(0).u_clamped[0],
                "X's cancelled beat writes V and leaves U and K_0");
      t.token(0, false);
      set_amp(t, 0, 10, 0, 0, 0);
      ck.expect(t.measured(0, 0) == 100 && !t.power_state(0).u_clamped[0], "X's uncancelled beat clears K_0");
    }
  }

  // canceller arithmetic
  {
    BgCancel c;
    c.en = true;
    c.offset = 2;
    c.amp[0] = {1000, -500};
    c.amp[1] = {-32767, 32767};
    BgCplx16 taps[64];
    for (int j = 0; j < 64; j++) taps[j] = {0, 0};
    taps[0] = {2000, 300};
    taps[63] = {32767, 32767};
    BgCplx16 s[80];
    for (int i = 0; i < 80; i++) s[i] = {100, 100};
    BgCplx16 t[80];
    for (int i = 0; i < 80; i++) t[i] = s[i];
    BgXrate::cancel_samples(c, 0, taps, s, 79);
    // r = C * h[0]: re (2,000,000 + 150,000 + 16,384) >> 15 = 66, im (300,000 - 1,000,000 + 16,384) >> 15 = -21
    ck.expect(s[2].re == 34 && s[2].im == 121, "sample 2 minus the reconstruction of tap 0");
    ck.expect(s[0].re == 100 && s[1].re == 100 && s[3].re == 100, "other samples untouched");
    // tap 63 at sample 65: C = (1000, -500), h = (32767, 32767): re = (32,767,000 + 16,383,500) >> 15
    ck.expect(s[65].re == 100 - 1500 && s[65].im == 100 - ((1000 * 32767 - 500 * 32767 + 16384) >> 15),
              "tap 63 lands at offset + 63");
    ck.expect(s[66].re == 100, "beyond tap 63 untouched");
    // loop 1 saturates: C = (-32767, 32767), h[63] = (32767, 32767): re = (-2 * 32767^2) >> 15 ~ -65534
    BgXrate::cancel_samples(c, 1, taps, t, 79);
    ck.expect(t[65].re == 32767 && t[65].im == 100, "saturation at +32767, imaginary part cancels");
    c.code_neg = true;
    BgCplx16 u[80];
    for (int i = 0; i < 80; i++) u[i] = {100, 100};
    BgXrate::cancel_samples(c, 0, taps, u, 79);
    // -h: re (-2,150,000 + 16,384) >> 15 = -66, im (700,000 + 16,384) >> 15 = 21
    ck.expect(u[2].re == 166 && u[2].im == 79, "code sign negates the taps");
  }
  return ck.finish();
}
