#!/usr/bin/env python3
"""Write stimulus and expected values of the bg_notch bench from the bit-accurate model.

Usage: notch_gen.py OUT_FILE SEED
Each segment starts from reset: 'seg NAME NSAMP CUT MODE', then 'cfg EN STEP LINK W0..W23' whenever
the registers change (word 8c+i is NOTCH_CFG[c][i], channel 2 being the E channel),
'smp XA XB XE YA YB YE LIMIT GUARD CLIP0 CLIP1 CLIP2 F0..F23' per sample with the status after it
(limit and guard bit and frequency 2i+l for loop l, 16+i for the E channel), and
'rep N CYCLES PD0 PD1 PD2 GD0 GD1 GD2' after each report sample, CYCLES being the publication delay
after the sample's acceptance. CUT > 0
asks the bench to reset the unit in mid-traffic after that many samples. MODE 0 drives samples
back to back, 1 one per 32 cycles, 2 with random gaps and output stalls. The file ends with 'end'.
"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import notch_model as nm  # noqa: E402


def word(en=1, frz=0, width=0, depth=255, freq=0.0):
    return (en & 1) | (frz & 1) << 1 | (width & 7) << 4 | (depth & 255) << 8 | (int(round(freq * 65536)) & 0xFFFF) << 16


def tone(n, freq, amp, phase=0.0, start=0):
    return amp * np.cos(2 * np.pi * freq * np.arange(start, start + n) + phase)


def to16(x):
    return [int(v) for v in np.clip(np.round(x), -32768, 32767)]


def pulses(n, peak, gri=2000, spacing=200):
    """eLoran-like 100 kHz pulse train: eight pulses every group, t^2 envelope peaking at 65 us."""
    t = np.arange(n) % gri
    x = np.zeros(n)
    for p in range(8):
        u = t - p * spacing
        r = np.clip(u, 0, None) / 65.0
        env = np.where((u > 0) & (u < 180), r * r * np.exp(2 - 2 * r), 0.0)
        x += (-1) ** p * peak * env * np.cos(2 * np.pi * 0.1 * u)
    return x


class Segment:
    def __init__(self, name, cut=0, mode=0):
        self.name = name
        self.cut = cut
        self.mode = mode
        self.samples = []  # (xa, xb, glb_en, step, words, link)
        self.e = []  # E-channel sample and words, set by e_channel

    def add(self, xa, xb, glb_en, step, words, link=0):
        for a, b in zip(xa, xb):
            self.samples.append((a, b, glb_en, step, [list(w) for w in words], link))


def segments(rng):
    segs = []
    idle = [[0] * 8 for _ in range(2)]

    # Adaptation onto CW tones in both loops, one notch each plus idle notches
    seg = Segment("adapt")
    n = 3000
    xa = to16(tone(n, 0.1234, 3000) + rng.normal(0, 200, n))
    xb = to16(tone(n, 0.0712, 6000, 1.0) + tone(n, 0.2710, 2000, 2.0) + rng.normal(0, 200, n))
    words = [[word(width=1, freq=0.118), word(en=0), word(width=4, freq=0.3)] + [0] * 5,
             [word(width=2, freq=0.075), word(width=2, depth=200, freq=0.265)] + [0] * 6]
    seg.add(xa, xb, 1, 10, words)
    segs.append(seg)

    # Freeze, depth and width changes while adapting, paced at one sample per 32 cycles
    seg = Segment("freeze_depth", mode=1)
    n = 800
    x = to16(tone(4 * n, 0.1811, 5000) + rng.normal(0, 300, 4 * n))
    y = to16(tone(4 * n, 0.3301, 1500) + rng.normal(0, 100, 4 * n))
    w0 = [[word(width=1, freq=0.17), word(width=3, freq=0.4)] + [0] * 6,
          [word(width=0, depth=128, freq=0.33)] + [0] * 7]
    seg.add(x[:n], y[:n], 1, 11, w0)
    w1 = [[word(width=1, frz=1, freq=0.17), word(width=3, freq=0.4)] + [0] * 6,
          [word(width=5, depth=255, freq=0.33)] + [0] * 7]
    seg.add(x[n:2 * n], y[n:2 * n], 1, 11, w1)
    w2 = [[word(width=6, depth=31, freq=0.17), word(width=3, frz=1, freq=0.4)] + [0] * 6,
          [word(width=5, depth=0, freq=0.33)] + [0] * 7]
    seg.add(x[2 * n:3 * n], y[2 * n:3 * n], 1, 9, w2)
    seg.add(x[3 * n:], y[3 * n:], 1, 12, w1)
    segs.append(seg)

    # Enable changes: notches and the bank switched off and on, init frequency changed with enable
    seg = Segment("enable", mode=2)
    n = 500
    x = to16(tone(6 * n, 0.2222, 4000) + tone(6 * n, 0.0606, 2500) + rng.normal(0, 100, 6 * n))
    y = to16(tone(6 * n, 0.4455, 3000) + rng.normal(0, 100, 6 * n))
    full = [[word(width=1, freq=0.21), word(width=1, freq=0.07)] + [word(en=0, freq=0.1)] * 6,
            [word(width=2, freq=0.44)] + [0] * 7]
    seg.add(x[:n], y[:n], 1, 10, full)
    part = [[word(en=0, width=1, freq=0.21), word(width=1, freq=0.07)] + [word(en=0, freq=0.1)] * 6,
            [word(width=2, freq=0.44)] + [0] * 7]
    seg.add(x[n:2 * n], y[n:2 * n], 1, 10, part)
    seg.add(x[2 * n:3 * n], y[2 * n:3 * n], 0, 10, full)
    moved = [[word(width=1, freq=0.25), word(width=1, freq=0.05)] + [word(en=0, freq=0.1)] * 6,
             [word(width=2, freq=0.43)] + [word(width=7, freq=0.001)] + [0] * 6]
    seg.add(x[3 * n:4 * n], y[3 * n:4 * n], 1, 10, moved)
    seg.add(x[4 * n:4 * n + 1], y[4 * n:4 * n + 1], 1, 10, idle)
    seg.add(x[4 * n + 1:], y[4 * n + 1:], 1, 8, moved)
    segs.append(seg)

    # CW tone stepped across the notches of loop 0, all eight notches of loop 1 on a tone pair
    seg = Segment("stepped")
    per = 1500
    freqs = [0.05, 0.09, 0.13, 0.17, 0.12, 0.06]
    xa = []
    for k, f in enumerate(freqs):
        xa += to16(tone(per, f, 4000, 0.3 * k, k * per) + rng.normal(0, 150, per))
    m = len(xa)
    xb = to16(tone(m, 0.15, 2000) + tone(m, 0.35, 2000) + rng.normal(0, 150, m))
    words = [[word(width=0, freq=0.1)] + [0] * 7,
             [word(width=w % 8, depth=255 - 16 * i, freq=0.05 * (i + 1)) for i, w in enumerate(range(8))]]
    seg.add(xa, xb, 1, 11, words)
    segs.append(seg)

    # Saturation and range limits: full-scale tones, notches pushed to both ends of the range
    seg = Segment("limits", mode=2)
    n = 1200
    xa = to16(tone(n, 0.002, 32767))
    xb = to16(rng.integers(-32768, 32768, n))
    words = [[word(width=7, freq=0.004), word(width=0, freq=0.49), word(width=7, freq=0.02)] + [0] * 5,
             [word(width=7, freq=0.495), word(width=3, freq=0.0), word(width=0, freq=0.25)] + [0] * 5]
    seg.add(xa, xb, 1, 0, words)
    segs.append(seg)

    # All 16 notches running, the longest delay report
    seg = Segment("all16")
    n = 1100
    xa = to16(tone(n, 0.031, 3000) + tone(n, 0.377, 3000) + rng.normal(0, 300, n))
    xb = to16(tone(n, 0.149, 3000) + tone(n, 0.412, 3000) + rng.normal(0, 300, n))
    words = [[word(frz=i % 2, width=i, depth=255 - 20 * i, freq=0.03 + 0.06 * i) for i in range(8)],
             [word(frz=(i + 1) % 2, width=7 - i, depth=100 + 20 * i, freq=0.47 - 0.06 * i)
              for i in range(8)]]
    seg.add(xa, xb, 1, 9, words)
    segs.append(seg)

    # eLoran band kept free: no interferer, a strong 100 kHz pulse train in loop 0 and a 100 kHz
    # tone in loop 1; notches started outside, inside and on the split of the band
    seg = Segment("band", mode=1)
    n = 4000
    xa = to16(pulses(n, 12000) + rng.normal(0, 30, n))
    xb = to16(tone(n, 0.1, 8000, 0.4) + rng.normal(0, 30, n))
    raw = 1 / 65536
    words = [[word(width=4, freq=0.084), word(width=4, freq=0.0886), word(width=4, freq=0.1126),
              word(width=4, freq=0.116), word(width=1, freq=0.084), word(width=1, freq=0.116)] + [0] * 2,
             [word(width=2, freq=0.095), word(width=2, freq=0.105), word(width=3, freq=6553 * raw),
              word(width=3, freq=6554 * raw), word(frz=1, width=4, freq=0.099),
              word(width=2, freq=5898 * raw), word(width=2, freq=7209 * raw), word(width=0, freq=0.3)]]
    seg.add(xa, xb, 1, 9, words)
    segs.append(seg)

    # Guard band: frozen notches asked for frequencies inside the guard band of their width, one on
    # an edge, wide adapting notches pulled towards a 100 kHz tone, then the widths of frozen
    # notches narrowed and widened, and the same words linked
    seg = Segment("guard", mode=1)
    n = 600
    xa = to16(pulses(4 * n, 9000) + tone(4 * n, 0.1, 4000, 0.7) + rng.normal(0, 30, 4 * n))
    xb = to16(tone(4 * n, 0.1, 6000, 0.2) + rng.normal(0, 30, 4 * n))
    raw = 1 / 65536
    first = [[word(frz=1, width=4, freq=0.095), word(frz=1, width=6, freq=0.098), word(frz=1, width=7, freq=0.1),
              word(frz=1, width=0, freq=0.12), word(frz=1, width=3, freq=0.09), word(width=0, freq=0.07),
              word(width=2, freq=0.13), word(frz=1, width=5, freq=6034 * raw)],
             [word(frz=1, width=6, freq=0.11), word(frz=1, width=6, depth=127, freq=0.105), word(width=1, freq=0.125),
              word(width=3, freq=0.0995), word(frz=1, width=1, freq=0.08), word(width=0, freq=0.2),
              word(frz=1, width=2, freq=7729 * raw), word(width=1, freq=4763 * raw)]]
    second = [list(first[0]), list(first[1])]
    second[0][0] = word(frz=1, width=7, freq=0.095)
    second[0][1] = word(frz=1, width=2, freq=0.098)
    second[0][3] = word(width=0, freq=0.12)
    second[1][0] = word(frz=1, width=0, freq=0.11)
    second[1][4] = word(width=1, freq=0.08)
    seg.add(xa[:n], xb[:n], 1, 8, first)
    seg.add(xa[n:2 * n], xb[n:2 * n], 1, 8, second)
    seg.add(xa[2 * n:3 * n], xb[2 * n:3 * n], 1, 8, first, link=1)
    seg.add(xa[3 * n:], xb[3 * n:], 1, 8, second, link=1)
    segs.append(seg)

    # Random configurations with register changes every few samples, some cut by a reset
    for r in range(6):
        n = int(rng.integers(600, 2200))
        seg = Segment(f"random{r}", cut=int(rng.integers(100, n)) if r % 2 == 0 else 0, mode=r % 3)
        xa = to16(tone(n, rng.uniform(0.01, 0.49), rng.uniform(100, 20000)) +
                  rng.normal(0, rng.uniform(1, 3000), n))
        xb = to16(tone(n, rng.uniform(0.01, 0.49), rng.uniform(100, 20000)) +
                  rng.normal(0, rng.uniform(1, 3000), n))
        pos = 0
        while pos < n:
            run = int(rng.integers(1, 300))
            words = [[int(rng.integers(0, 1 << 32)) if rng.random() < 0.7 else 0 for _ in range(8)]
                     for _ in range(2)]
            seg.add(xa[pos:pos + run], xb[pos:pos + run], int(rng.random() < 0.9),
                    int(rng.integers(0, 16)), words)
            pos += run
        segs.append(seg)
    return segs


# Guard band edges of the unit section, per width
GUARD_LO = (3856, 4763, 5376, 5740, 5923, 6034, 6080, 6105)
GUARD_HI = (9208, 8337, 7729, 7366, 7182, 7071, 7026, 7002)


def band_check(seg, bank, words, n, state):
    """Adapting notches stay on their side of the band and out of the guard band, frozen ones out
    of the guard band with the guard flag set exactly when they sit on its edge."""
    for l in range(len(words)):
        for i in range(8):
            w = words[l][i]
            if not (w & 1) or n == 0:
                continue
            f = bank.sections[l][i].f
            init = nm.clamp_f(((w >> 16) & 0xFFFF) << 16)
            upper = init >= nm.BAND_SPLIT
            width = (w >> 4) & 7
            edge = (GUARD_HI[width] if upper else GUARD_LO[width]) << 16
            if (w >> 1) & 1:
                ok = f >= edge if upper else f <= edge
                ok = ok and bank.guard[l][i] == int(f == edge)
            elif n >= 2:
                ok = f >= max(nm.BAND_HI, edge) if upper else f <= min(nm.BAND_LO, edge)
            else:
                ok = True
            if not ok:
                sys.exit(f"{seg.name}: sample {n}, notch {l}/{i} started at {init >> 16} is at {f / 65536:.2f}, "
                         f"guard flag {bank.guard[l][i]}")
            near = max(nm.BAND_HI, edge) if upper else min(nm.BAND_LO, edge)
            state["edge"] += f == near and not (w >> 1) & 1


def e_channel(rng, segs):
    """E-channel stimulus and registers for the loops' segments, from a generator of its own so that
    the loops' stimulus of a seed stays as it was."""
    raw = 1 / 65536
    for seg in segs:
        n = len(seg.samples)
        name = seg.name
        loops = [s[4] for s in seg.samples]
        if name == "adapt":
            x = to16(tone(n, 0.2017, 5000, 0.5) + rng.normal(0, 200, n))
            words = [[word(width=1, freq=0.19), 0, word(width=3, depth=180, freq=0.42)] + [0] * 5] * n
        elif name == "freeze_depth":
            x = to16(tone(n, 0.0555, 4000) + rng.normal(0, 200, n))
            # the loop 0 sequence of freeze, width and depth changes, moved onto the E tone
            words = [[(w & 0xFFFF) | word(freq=0.06) & ~0xFFFF if w & 1 else w for w in ws[0]] for ws in loops]
        elif name in ("enable", "random0", "random1", "random2", "random3", "random4", "random5"):
            x = to16(tone(n, rng.uniform(0.01, 0.49), rng.uniform(100, 20000)) +
                     rng.normal(0, rng.uniform(1, 3000), n))
            if name == "enable":
                words = [ws[0] for ws in loops]
            else:
                words = []
                while len(words) < n:
                    run = int(rng.integers(1, 300))
                    ws = [int(rng.integers(0, 1 << 32)) if rng.random() < 0.7 else 0 for _ in range(8)]
                    words += [ws] * run
                words = words[:n]
        elif name == "stepped":
            # E notches off: the samples pass unchanged
            x = to16(rng.normal(0, 3000, n))
            words = [[0] * 8] * n
        elif name == "limits":
            x = to16(rng.integers(-32768, 32768, n))
            words = [[word(width=7, freq=0.495), word(width=0, freq=0.0), word(width=7, freq=0.003)] + [0] * 5] * n
        elif name == "all16":
            # all 24 notches running, the longest delay report
            x = to16(tone(n, 0.211, 3000) + tone(n, 0.333, 3000) + rng.normal(0, 300, n))
            words = [[word(frz=i % 3 == 0, width=(3 * i) % 8, depth=250 - 25 * i, freq=0.02 + 0.065 * i)
                      for i in range(8)]] * n
        elif name == "guard":
            x = to16(tone(n, 0.1, 5000, 2.1) + rng.normal(0, 30, n))
            words = [[word(frz=1, width=6, freq=0.098), word(frz=1, width=4, freq=0.1), word(width=0, freq=0.16),
                      word(width=3, freq=0.088), word(frz=1, width=7, freq=7002 * raw), 0, 0,
                      word(frz=1, width=1, freq=0.0)]] * n
        elif name == "band":
            x = to16(pulses(n, 9000, spacing=210) + tone(n, 0.1, 3000, 1.2) + rng.normal(0, 30, n))
            words = [[word(width=4, freq=0.086), word(width=4, freq=0.114), word(width=2, freq=6553 * raw),
                      word(width=2, freq=6554 * raw), word(frz=1, width=5, freq=0.1), 0, 0,
                      word(width=3, freq=0.0999)]] * n
        else:
            x = [0] * n
            words = [[0] * 8] * n
        seg.e = list(zip(x, words))


def link_segments(rng):
    """Link mode: a CW on one channel with the link on, so all three channels must see the same
    filter, the link cleared and set again with other words in NOTCH_CFG[1] and [2], and random
    link changes with stalls and a reset in mid-traffic."""
    segs = []
    seg = Segment("link", mode=1)
    n = 900
    xa = to16(pulses(4 * n, 1500) + rng.normal(0, 100, 4 * n))
    xb = to16(pulses(4 * n, 1000, spacing=190) + rng.normal(0, 100, 4 * n))
    xe = to16(tone(4 * n, 0.1421, 7000) + rng.normal(0, 100, 4 * n))
    own = [[word(width=2, freq=0.136), word(width=4, freq=0.3), 0, 0, 0, 0, 0, word(width=6, freq=0.02)],
           [word(width=1, freq=0.25), 0, word(width=3, depth=128, freq=0.41)] + [0] * 5,
           [word(width=5, freq=0.17), word(frz=1, width=2, freq=0.44)] + [0] * 6]
    other = [list(own[0]), [word(width=0, freq=0.07)] + [0] * 7, [word(width=7, freq=0.38)] * 8]
    seg.add(xa[:n], xb[:n], 1, 6, own, link=1)
    seg.add(xa[n:2 * n], xb[n:2 * n], 1, 6, own, link=0)
    seg.add(xa[2 * n:3 * n], xb[2 * n:3 * n], 1, 6, other, link=0)
    seg.add(xa[3 * n:], xb[3 * n:], 1, 6, other, link=1)
    seg.e = [(v, None) for v in xe]
    segs.append(seg)
    for r in range(2):
        n = int(rng.integers(1200, 2000))
        seg = Segment(f"link_random{r}", cut=int(rng.integers(300, n)) if r == 0 else 0, mode=2)
        xs = [to16(tone(n, rng.uniform(0.01, 0.49), rng.uniform(100, 20000)) +
                   rng.normal(0, rng.uniform(1, 3000), n)) for _ in range(3)]
        pos = 0
        while pos < n:
            run = int(rng.integers(1, 200))
            words = [[int(rng.integers(0, 1 << 32)) if rng.random() < 0.7 else 0 for _ in range(8)]
                     for _ in range(3)]
            seg.add(xs[0][pos:pos + run], xs[1][pos:pos + run], int(rng.random() < 0.95),
                    int(rng.integers(0, 16)), words, link=int(rng.random() < 0.6))
            pos += run
        seg.e = [(v, None) for v in xs[2]]
        segs.append(seg)
    return segs


OFF_SAMPLES = 4


def stack_segments(rng):
    """Frozen full notches stacked on guard-band edges, the longest stack corrections: eight of width 3
    on LOW[3] in both loops, then equal stacks on other edges, every width on one edge, both edges
    at once and lower depths, and notches on either side of the stack correction's gate, each held
    for two reports."""
    raw = 1 / 65536
    seg = Segment("stack", mode=1)
    n = 600

    def stack(widths, upper, depth=255):
        return [word(frz=1, width=w, depth=depth, freq=(GUARD_HI[w] if u else GUARD_LO[w]) * raw)
                for w, u in zip(widths, upper)]

    def at(w, theta, depth=255):
        return word(frz=1, width=w, depth=depth, freq=theta * raw)

    span = nm.GATE_SPAN
    gate_edges = [
        [at(0, GUARD_LO[0] - span[0]), at(0, GUARD_LO[0] - span[0] - 1), at(3, GUARD_LO[3] - span[3]),
         at(3, GUARD_LO[3] - span[3] - 1), at(5, GUARD_HI[5] + span[5]), at(5, GUARD_HI[5] + span[5] + 1),
         at(7, GUARD_HI[7] + span[7]), at(1, 1000)],
        [at(1, GUARD_LO[1] - span[1] // 2)] * 4 + [at(2, 20000), at(0, 700), at(2, GUARD_HI[2] + span[2] + 300),
                                                 at(6, GUARD_HI[6] + span[6] + 1)],
        [at(4, GUARD_HI[4] + span[4] // 2, 191)] * 6 + [at(4, GUARD_HI[4] + span[4] + 1)] * 2,
    ]
    sets = [
        [stack([3] * 8, [0] * 8), stack([3] * 8, [0] * 8), [0] * 8],
        [stack([4] * 8, [1] * 8), stack([5] * 8, [0] * 8), stack([4] * 8, [0] * 8)],
        [stack(range(8), [0] * 8), stack(range(8), [1] * 8), stack([3] * 8, [0, 1] * 4)],
        [stack([0] * 8, [0] * 8), stack([6] * 8, [1] * 8, 127), stack([2] * 8, [0] * 8, 191)],
        gate_edges,
    ]
    xs = [to16(pulses(len(sets) * n, 6000) + rng.normal(0, 50, len(sets) * n)) for _ in range(3)]
    for k, words in enumerate(sets):
        part = [x[k * n:(k + 1) * n] for x in xs[:2]]
        if words is gate_edges:
            # A frozen notch that keeps running keeps its frequency, so the notches stop for a few
            # samples and start again from their own
            seg.add(part[0][:OFF_SAMPLES], part[1][:OFF_SAMPLES], 1, 9, [[0] * 8] * 3)
            part = [x[OFF_SAMPLES:] for x in part]
        seg.add(part[0], part[1], 1, 9, words)
    seg.e = [(v, None) for v in xs[2]]
    return [seg]


def link_check(seg, bank, link, held, n):
    """With the link held since the previous sample the three channels run one filter."""
    if not (link and held):
        return 0
    for i in range(8):
        if (len({bank.freq[c][i] for c in range(3)}) != 1 or len({bank.limit[c][i] for c in range(3)}) != 1
                or len({bank.guard[c][i] for c in range(3)}) != 1):
            sys.exit(f"{seg.name}: sample {n}, linked notch {i} differs between channels")
    return 1


def emit(seg, lines, stats):
    total = len(seg.samples) if seg.cut == 0 else seg.cut
    lines.append(f"seg {seg.name} {total} {seg.cut} {seg.mode}")
    bank = nm.Bank(nm.CHANS)
    last = None
    state = {"edge": 0}
    held = False
    prev_link = 0
    for n, ((xa, xb, en, step, words, link), (xe, e_words)) in enumerate(zip(seg.samples[:total], seg.e)):
        if e_words is not None:
            words = words[:2] + [list(e_words)]
        key = (en, step, link, tuple(tuple(w) for w in words))
        if key != last:
            flat = [words[c][i] for c in range(3) for i in range(8)]
            lines.append(f"cfg {en} {step:x} {link} " + " ".join(f"{w:08x}" for w in flat))
            last = key
        held = link == prev_link and n > 0
        prev_link = link
        ys = bank.sample(xa, xb, en, step, words, xe, link)
        stats["linked"] += link_check(seg, bank, link, held, n)
        if seg.name == "band" or (seg.name == "guard" and not link):
            band_check(seg, bank, words, n, state)
        limit = sum(bank.limit[l][i] << (2 * i + l) for l in range(2) for i in range(8))
        limit |= sum(bank.limit[2][i] << (16 + i) for i in range(8))
        guard = sum(bank.guard[l][i] << (2 * i + l) for l in range(2) for i in range(8))
        guard |= sum(bank.guard[2][i] << (16 + i) for i in range(8))
        state["guard"] = state.get("guard", 0) | guard
        freqs = " ".join(f"{bank.freq[l][i]:04x}" for i in range(8) for l in range(2))
        freqs += " " + " ".join(f"{bank.freq[2][i]:04x}" for i in range(8))
        outs = " ".join(f"{v & 0xffff:04x}" for v in (xa, xb, xe, *ys))
        clips = " ".join(f"{c:04x}" for c in bank.clip)
        lines.append(f"smp {outs} {limit:06x} {guard:06x} {clips} {freqs}")
        if bank.reports and bank.reports[-1][0] == n:
            d = bank.reports[-1][1]
            vals = [d[f"phase_delay{c}"] for c in range(3)] + [d[f"group_delay{c}"] for c in range(3)]
            if link and held and len(set(vals[:3])) + len(set(vals[3:])) != 2:
                sys.exit(f"{seg.name}: linked report of sample {n} differs between channels")
            lines.append(f"rep {n} {nm.PUBLISH_DELAY} " +
                         " ".join(f"{v & 0xffffffff:08x}" for v in vals))
    if seg.name == "band":
        ends = [[bank.sections[l][i].f / 65536 for i in range(8)] for l in range(3)]
        print(f"band: final frequencies {ends}, {state['edge']} notch-samples on a band edge")
        if state["edge"] == 0:
            sys.exit("band: no notch reached a band edge, the segment does not exercise the rule")
    if seg.name == "guard":
        print(f"guard: guard flags seen {state.get('guard', 0):06x}, {state['edge']} adapting notch-samples "
              f"on a near edge")
        if bin(state.get("guard", 0)).count("1") < 12:
            sys.exit("guard: fewer than 12 notches showed the guard flag, the segment does not exercise the rule")
    if seg.name == "link":
        # the E tone is held by a linked notch, so the loops' notches sit on it too
        f_tone = round(0.1421 * 65536)
        near = [abs(bank.freq[c][0] - f_tone) for c in range(3)]
        print(f"link: linked notch 0 at {bank.freq[0][0]}, tone at {f_tone}")
        sys.stdout.flush()
        if max(near) > 64:
            sys.exit("link: the linked notch did not settle on the E-channel tone")


def main():
    out = Path(sys.argv[1])
    out.parent.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(int(sys.argv[2]))
    e_rng = np.random.default_rng(int(sys.argv[2]) + 1000)
    segs = segments(rng)
    e_channel(e_rng, segs)
    segs += link_segments(e_rng)
    segs += stack_segments(np.random.default_rng(int(sys.argv[2]) + 2000))
    lines = []
    stats = {"linked": 0}
    for seg in segs:
        emit(seg, lines, stats)
    lines.append("end")
    out.write_text("\n".join(lines) + "\n")
    print(f"{stats['linked']} linked samples with one filter in the three channels")


if __name__ == "__main__":
    main()
