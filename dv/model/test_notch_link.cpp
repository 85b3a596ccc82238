// Notch bank model with the E channel: its own notches, the link mode's shared settings and
// frequency, and the restart on a change of the link

#include <cmath>
#include <random>
#include <string>

#include "bg_model.h"
#include "test_check.h"

namespace {

const double kPi = 3.14159265358979323846;

uint32_t word(bool en, bool frz, unsigned w, unsigned d, unsigned f0) {
  return (en ? 1u : 0u) | (frz ? 2u : 0u) | (w << 4) | (d << 8) | (f0 << 16);
}

int16_t tone(uint64_t n, double f, double a, double ph = 0) {
  return int16_t(std::lround(a * std::cos(2 * kPi * f * double(n) + ph)));
}

}  // namespace

int main() {
  Checker ck("model_notch_link");
  const uint32_t ctrl = 1 | (9u << 4);  // enabled, step shift 9
  std::mt19937_64 rng(3);
  std::uniform_int_distribution<int> d(-8000, 8000);

  // E notches off and no link: the loops' outputs, frequencies and reports are those of the two-loop call
  {
    BgNotch two, three;
    uint32_t c2[2][8] = {}, c3[3][8] = {};
    c2[0][0] = c3[0][0] = word(true, false, 4, 255, 3000);
    c2[1][3] = c3[1][3] = word(true, false, 5, 200, 12000);
    int bad = 0;
    for (uint64_t n = 0; n < 3000; n++) {
      const int16_t x2[2] = {int16_t(tone(n, 0.05, 6000) + d(rng) / 8), tone(n, 0.18, 5000)};
      const int16_t x3[3] = {x2[0], x2[1], int16_t(d(rng))};
      int16_t y2[2], y3[3];
      two.sample(x2, ctrl, c2, y2);
      three.sample(x3, ctrl, c3, false, y3);
      if (y2[0] != y3[0] || y2[1] != y3[1] || y3[2] != x3[2] || two.freq_word(0, 0) != three.freq_word(0, 0) ||
          two.freq_word(1, 3) != three.freq_word(1, 3) || two.clip(1) != three.clip(1))
        bad++;
      if (two.reported() && two.report() != three.report()) bad++;
    }
    ck.expect(bad == 0, "E notches off, no link: loops as in the two-loop bank (" + std::to_string(bad) + " differ)");
  }

  // the E channel's own notches adapt like a loop's
  {
    BgNotch loop, e;
    uint32_t cl[3][8] = {}, ce[3][8] = {};
    cl[0][2] = word(true, false, 4, 255, 3000);
    ce[2][2] = word(true, false, 4, 255, 3000);
    int bad = 0;
    for (uint64_t n = 0; n < 4000; n++) {
      const int16_t v = int16_t(tone(n, 0.06, 7000) + d(rng) / 16);
      const int16_t xl[3] = {v, 0, 0}, xe[3] = {0, 0, v};
      int16_t yl[3], ye[3];
      loop.sample(xl, ctrl, cl, false, yl);
      e.sample(xe, ctrl, ce, false, ye);
      if (yl[0] != ye[2] || loop.freq_word(0, 2) != e.freq_word(2, 2)) bad++;
      if (loop.reported() && (loop.report().phase[0] != e.report().phase[2] || e.report().phase[0] != 0)) bad++;
    }
    ck.expect(bad == 0, "E channel notch equals a loop notch on the same input");
  }

  // link: one settings word and one frequency; with the tone on loop 0 alone the other channels add
  // no vote, so the frequency follows the single-channel rule
  {
    BgNotch single, linked;
    uint32_t cs[3][8] = {}, cl[3][8] = {};
    cs[0][0] = word(true, false, 4, 255, 3000);
    cl[0][0] = word(true, false, 4, 255, 3000);
    cl[1][0] = word(false, false, 0, 0, 9000);  // ignored while linked
    cl[2][0] = word(true, true, 7, 10, 20000);
    int bad = 0, moved = 0;
    for (uint64_t n = 0; n < 4000; n++) {
      const int16_t v = tone(n, 0.055, 7000);
      const int16_t xs[3] = {v, 0, 0}, xl[3] = {v, 0, 0};
      int16_t ys[3], yl[3];
      single.sample(xs, ctrl, cs, false, ys);
      linked.sample(xl, ctrl, cl, true, yl);
      if (ys[0] != yl[0] || single.freq_word(0, 0) != linked.freq_word(0, 0)) bad++;
      if (linked.freq_word(1, 0) != linked.freq_word(0, 0) || linked.freq_word(2, 0) != linked.freq_word(0, 0)) bad++;
      if (n > 0 && linked.freq_word(0, 0) != (3000u << 16)) moved = 1;
    }
    ck.expect(bad == 0 && moved, "linked frequency with one active channel follows the single-channel rule");

    // the same input on all three channels: identical outputs and reports, one frequency
    BgNotch all;
    int diff = 0;
    for (uint64_t n = 0; n < 3000; n++) {
      const int16_t v = int16_t(tone(n, 0.07, 6000) + d(rng) / 8);
      const int16_t x[3] = {v, v, v};
      int16_t y[3];
      all.sample(x, ctrl, cl, true, y);
      if (y[1] != y[0] || y[2] != y[0] || all.limit(2, 0) != all.limit(0, 0)) diff++;
      if (all.reported() && (all.report().phase[2] != all.report().phase[0] ||
                             all.report().group[1] != all.report().group[0] || all.report().phase[0] == 0))
        diff++;
    }
    ck.expect(diff == 0, "linked: the three channels see one filter and report alike");

    // the products are summed, not their signs: a strong CW on loop 0 decides the direction on its
    // own against weaker tones on the other side on loop 1 and the E channel, which two of three
    // sign votes would follow
    BgNotch sum;
    for (uint64_t n = 0; n < 8000; n++) {
      const int16_t v = tone(n, 0.055, 7000), weak = tone(n, 0.02, 300);
      const int16_t x[3] = {v, weak, weak};
      int16_t y[3];
      sum.sample(x, ctrl, cl, true, y);
    }
    const int f_end = int(sum.freq(0, 0));
    ck.expect(std::abs(f_end - int(std::lround(0.055 * 65536))) < 40 && sum.freq(2, 0) == sum.freq(0, 0),
              "the summed products follow the strong CW: " + std::to_string(f_end) + " (3,604 wanted)");
  }

  // a change of the link restarts every notch from its initial frequency
  {
    BgNotch b;
    uint32_t c[3][8] = {};
    c[0][1] = word(true, false, 4, 255, 3000);
    c[2][1] = word(true, false, 4, 255, 5000);
    int16_t y[3];
    for (uint64_t n = 0; n < 2000; n++) {
      const int16_t x[3] = {tone(n, 0.055, 7000), 0, tone(n, 0.055, 7000)};
      b.sample(x, ctrl, c, false, y);
    }
    const bool adapted = b.freq_word(0, 1) != (3000u << 16) && b.freq_word(2, 1) != (5000u << 16);
    const int16_t x[3] = {100, 0, 100};
    b.sample(x, ctrl, c, true, y);  // snapshot with the link set
    const bool restarted = b.freq_word(0, 1) == (3000u << 16) && b.freq_word(2, 1) == (3000u << 16) &&
                           b.freq_word(1, 1) == (3000u << 16);
    b.sample(x, ctrl, c, false, y);  // cleared again: the channels' own words
    const bool back = b.freq_word(0, 1) == (3000u << 16) && b.freq_word(2, 1) == (5000u << 16) &&
                      b.freq_word(1, 1) == (256u << 16);
    ck.expect(adapted && restarted && back, "link set and cleared: every notch restarts from its own f0");
  }

  // linked guard band: loop 0's word gives the width and f0 of every channel, on the edge of its
  // width with the guard flag in all three; cleared, each channel its own word
  {
    BgNotch b;
    uint32_t c[3][8] = {};
    c[0][0] = word(true, true, 6, 255, 6422);  // 98 kHz, runs on 6080
    c[1][0] = word(true, true, 0, 255, 5000);  // 76 kHz, inside the band of width 0, runs on 3856
    c[2][0] = word(true, true, 2, 255, 6700);  // upper side, runs on 7729
    int16_t y[3];
    const int16_t x[3] = {100, -100, 50};
    b.sample(x, ctrl, c, true, y);
    b.sample(x, ctrl, c, true, y);
    b.sample(x, ctrl, c, true, y);
    bool linked = true;
    for (unsigned l = 0; l < 3; l++) linked = linked && b.freq(l, 0) == 6080 && b.guard(l, 0) && !b.limit(l, 0);
    b.sample(x, ctrl, c, false, y);  // restarts from f0g of each channel's own word, flags clear
    const bool restart = b.freq(0, 0) == 6080 && b.freq(1, 0) == 3856 && b.freq(2, 0) == 7729 && !b.guard(0, 0) &&
                         !b.guard(1, 0) && !b.guard(2, 0);
    b.sample(x, ctrl, c, false, y);
    const bool own = b.freq(0, 0) == 6080 && b.freq(1, 0) == 3856 && b.freq(2, 0) == 7729 && b.guard(0, 0) &&
                     b.guard(1, 0) && b.guard(2, 0);
    ck.expect(linked, "linked: loop 0's width 6 word puts all three channels on 6080 with the guard flag");
    ck.expect(restart && own, "link cleared: f0g of each channel's own word, guard flags again from the next sample");
  }
  return ck.finish();
}
