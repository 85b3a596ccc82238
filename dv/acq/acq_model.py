#!/usr/bin/env python3
"""Reference model of the acquisition unit and scenario writer for its testbench.

The model follows the acquisition unit section of the specification: fold, pass arithmetic,
local maxima, peak order and handoff projection. It writes one event file per test, which the
testbench replays and checks line by line.
"""
import argparse
import os
import random

import numpy as np

FE_ACQ_DELAY = 688 // 16
MODES = {0: (16, 1), 1: (8, 2), 2: (4, 4), 3: (4, 4)}


class Settings:
    def __init__(self, mode, gri, frac, folds, pulses, spacing, codes, taps):
        self.mode, self.gri, self.frac = mode, gri, frac
        self.folds_reg, self.pulses_reg, self.spacing = folds, pulses, spacing
        self.codes = codes  # ma, mb, sa, sb
        self.taps = taps    # 16 complex (re, im)

    @property
    def folds(self):
        return min(max(self.folds_reg, 16), 64)

    @property
    def pulses(self):
        return min(max(self.pulses_reg, 1), 16)

    @property
    def g_q32(self):
        return (self.gri << 32) | self.frac

    @property
    def fold_len(self):
        lint = self.gri >> 3
        lfrac = ((self.gri & 7) << 32) | self.frac
        return lint, lfrac, lint + (1 if lfrac else 0)

    def accepted(self, depth):
        g = self.g_q32
        if g <= (120 << 32) or g > ((8 * depth) << 32):
            return False
        return ((self.pulses - 1) * self.spacing) << 32 < g

    def cfg_line(self):
        t = " ".join("%d %d" % (re, im) for re, im in self.taps)
        c = " ".join("%d" % c for c in self.codes)
        return "C %d %d %d %d %d %d %s %s" % (self.mode, self.gri, self.frac, self.folds_reg,
                                             self.pulses_reg, self.spacing, c, t)


def accumulate(settings, beats):
    """Exact fold of one accumulation: beats is a list of (m, (re, im), (re, im))."""
    lint, lfrac, lc = settings.fold_len
    re = np.zeros((2, lc), dtype=np.int64)
    im = np.zeros((2, lc), dtype=np.int64)
    e, f, phi, reach = 0, 0, 0, 0
    count = 0
    for m, x0, x1 in beats:
        n = lint + (1 if phi < lfrac else 0)
        first = e >= reach
        for loop, x in enumerate((x0, x1)):
            if first:
                re[loop, e] = x[0]
                im[loop, e] = x[1]
            else:
                re[loop, e] += x[0]
                im[loop, e] += x[1]
        if first:
            reach = e + 1
        count += 1
        if e + 1 == n:
            e = 0
            f += 1
            phi = (phi - lfrac) % (1 << 35)
            if f == settings.folds:
                return re, im, count
        else:
            e += 1
    return None


def accumulation_length(settings):
    lint, lfrac, _ = settings.fold_len
    phi, total = 0, 0
    for _ in range(settings.folds):
        total += lint + (1 if phi < lfrac else 0)
        phi = (phi - lfrac) % (1 << 35)
    return total


def pulse_delays(settings):
    _, _, lc = settings.fold_len
    out = []
    for g in range(2):
        for p in range(settings.pulses):
            pos = g * settings.g_q32 + ((p * settings.spacing) << 32)
            d = (pos + (1 << 35)) >> 36
            if d >= lc:
                d -= lc
            out.append((g, p, d))
    return out


def correlate(settings, re, im):
    """Energies E[h][o] of every offset for both hypotheses."""
    _, _, lc = settings.fold_len
    taps, step = MODES[settings.mode]
    folds = settings.folds
    shift = 4 if folds <= 16 else (5 if folds <= 32 else 6)
    xr = re >> shift
    xi = im >> shift
    assert xr.min() >= -32768 and xr.max() <= 32767
    cr = np.array([t[0] for t in settings.taps[:taps]], dtype=np.int64)
    ci = np.array([t[1] for t in settings.taps[:taps]], dtype=np.int64)
    offs = np.arange(lc)
    energy = np.zeros((2, lc), dtype=np.int64)
    sums = np.zeros((2, 2, 2, lc), dtype=np.int64)  # hyp, loop, part
    codes = settings.codes
    for g, p, d in pulse_delays(settings):
        sign_m = -1 if (codes[g] >> p) & 1 else 1
        sign_s = -1 if (codes[2 + g] >> p) & 1 else 1
        for loop in range(2):
            yr = np.zeros(lc, dtype=np.int64)
            yi = np.zeros(lc, dtype=np.int64)
            for k in range(taps):
                idx = (offs + d + k) % lc
                sr = xr[loop, idx]
                si = xi[loop, idx]
                yr += sr * cr[k] - si * ci[k]
                yi += sr * ci[k] + si * cr[k]
            zr = yr >> 8
            zi = yi >> 8
            for h, s in enumerate((sign_m, sign_s)):
                sums[h, loop, 0] += s * zr
                sums[h, loop, 1] += s * zi
    for h in range(2):
        for loop in range(2):
            for part in range(2):
                c = sums[h, loop, part] >> 2
                energy[h] += c * c
    return energy


def peaks(energy):
    lc = energy.shape[1]
    cands = []
    for h in range(2):
        e = energy[h]
        for o in range(lc):
            prev = e[(o - 1) % lc]
            nxt = e[(o + 1) % lc]
            if e[o] > prev and e[o] >= nxt:
                cands.append((-int(e[o]), o, h))
    cands.sort()
    top = [(o, h, -ne) for ne, o, h in cands[:8]]
    return top, len(cands)


# Nulling: the matrix a publication carries, and the product the fold takes in place of the loops

IDENT_DIAG = 16384


class Matrix:
    def __init__(self, ident=1, sat=0, m_last=0, k=0, diag=(IDENT_DIAG,) * 3,
                 off=((0, 0), (0, 0), (0, 0))):
        self.ident, self.sat, self.m_last, self.k = ident, sat, m_last & 0xFFFFFFFF, k
        self.diag = tuple(diag)
        self.off = tuple(off)  # M01, M02, M12 as (re, im)

    def line(self):
        o = " ".join("%d %d" % c for c in self.off)
        return "MT %d %d %d %d %d %d %d %s" % (self.ident, self.sat, self.m_last, self.k,
                                               self.diag[0], self.diag[1], self.diag[2], o)


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def conj(a):
    return (a[0], -a[1])


def rnd15_sat16(v):
    r = (v + (1 << 14)) >> 15
    return max(-32768, min(32767, r))


def null_product(mat, x0, x1, x2):
    """z_k = sat16(rnd(sum_j M_kj x_j, 15)) for rows 0 and 1, or the raw loops."""
    if mat.ident or mat.sat:
        return x0, x1
    m00 = (mat.diag[0], 0)
    m11 = (mat.diag[1], 0)
    m01, m02, m12 = mat.off
    rows = ((m00, m01, m02), (conj(m01), m11, m12))
    out = []
    for row in rows:
        acc = [0, 0]
        for m, x in zip(row, (x0, x1, x2)):
            p = cmul(m, x)
            acc[0] += p[0]
            acc[1] += p[1]
        out.append((rnd15_sat16(acc[0]), rnd15_sat16(acc[1])))
    return out[0], out[1]


def choose(cur, prev, q):
    """The newest of the two with m_last < 4q - 64, as a signed 32-bit difference."""
    d = (4 * q - 65 - cur.m_last) & 0xFFFFFFFF
    return prev if d >= (1 << 31) else cur


WRAP = 1 << 64


def signed64(value):
    """A 64-bit index as the event files carry it, read back with %d."""
    value %= WRAP
    return value - WRAP if value >= 1 << 63 else value


def project(origin_n, offset, settings_gri_q32, now, lead):
    """First grid start not before now + lead, with the first start taken within 2^63 samples."""
    target = (now + lead) % WRAP
    distance = signed64(target - origin_n - 16 * offset)
    base = (target - distance) << 32
    interval = 2 * settings_gri_q32
    if distance <= 0:
        return base % (WRAP << 32)
    k = -((base - (target << 32)) // interval)  # ceil((target - base) / interval)
    return (base + k * interval) % (WRAP << 32)


class Scenario:
    def __init__(self, name, depth, seed, gap=6):
        self.name, self.depth = name, depth
        self.rng = random.Random(seed)
        self.lines = ["G %d" % gap]
        self.m = 1000 + self.rng.randrange(1000)
        self.epoch = None  # (settings, beats since the accepted start)
        self.pass_count = 0
        self.tables = {}
        self.last_table = None
        self.stations = []
        self.noise = 300
        self.notes = []
        # E channel: matrices, the choice of the current accumulation and a common interferer
        self.e_chan = False
        self.cur = Matrix()
        self.prev = Matrix()
        self.chosen = None
        self.interferer = None
        # Cycles the nulling product adds before the fold write, which move the pass launch
        self.fold_delay = 0

    # stimulus
    def sample(self, m):
        out = []
        for loop in range(2):
            r = self.rng.gauss(0, self.noise) if self.noise else 0.0
            i = self.rng.gauss(0, self.noise) if self.noise else 0.0
            for st in self.stations:
                r_add, i_add = st.value(m, loop)
                r += r_add
                i += i_add
            out.append((max(-32768, min(32767, int(round(r)))),
                        max(-32768, min(32767, int(round(i))))))
        return out

    def sample3(self, m):
        """Both loops and the E channel, with the interferer in all three."""
        x = self.sample(m)
        r = self.rng.gauss(0, self.noise) if self.noise else 0.0
        i = self.rng.gauss(0, self.noise) if self.noise else 0.0
        x.append((r, i))
        if self.interferer is not None:
            amp, step, gains = self.interferer
            ang = 2 * np.pi * step * m
            base = (amp * np.cos(ang), amp * np.sin(ang))
            for c in range(3):
                g = gains[c]
                r, i = x[c]
                x[c] = (r + base[0] * g[0] - base[1] * g[1], i + base[0] * g[1] + base[1] * g[0])
        return [(max(-32768, min(32767, int(round(r)))), max(-32768, min(32767, int(round(i)))))
                for r, i in x]

    def publish(self, mat):
        self.lines.append(mat.line())
        self.prev = self.cur
        self.cur = mat

    def beats(self, count):
        for _ in range(count):
            if self.e_chan:
                x0, x1, x2 = self.sample3(self.m)
                self.lines.append("B3 %d %d %d %d %d %d %d" % (self.m, x0[0], x0[1], x1[0], x1[1],
                                                             x2[0], x2[1]))
                self.fold_beat(self.m, x0, x1, x2)
            else:
                x0, x1 = self.sample(self.m)
                self.lines.append("B %d %d %d %d %d" % (self.m, x0[0], x0[1], x1[0], x1[1]))
                if self.epoch is not None:
                    self.epoch[1].append((self.m, x0, x1))
                    self.check_accumulation()
            self.m += 1

    def fold_beat(self, m, x0, x1, x2):
        if self.epoch is None:
            return
        if not self.epoch[1]:
            self.chosen = choose(self.cur, self.prev, m)
        z0, z1 = null_product(self.chosen, x0, x1, x2)
        self.epoch[1].append((m, z0, z1))
        self.check_accumulation()

    def check_accumulation(self):
        settings, beats, acc = self.epoch
        need = accumulation_length(settings)
        if len(beats) == need:
            re, im, _ = accumulate(settings, beats)
            energy = correlate(settings, re, im)
            top, count = peaks(energy)
            self.pass_count += 1
            origin = 16 * beats[0][0] - FE_ACQ_DELAY
            self.tables[self.pass_count] = (settings, origin, top, count)
            acc.append(self.pass_count)
            self.epoch = (settings, [], acc)

    def config(self, settings):
        self.lines.append(settings.cfg_line())
        self.pending = settings

    def strobe(self, start=0, stop=0, rearm=0):
        self.lines.append("K %d %d %d" % (start, stop, rearm))
        if start:
            if self.pending.accepted(self.depth):
                self.epoch = (self.pending, [], [])
                return True
            return False
        if stop:
            self.epoch = None
        return None

    def wait_done(self, npass):
        settings, origin, top, count = self.tables[npass]
        self.lines.append("W")
        self.expect_table(npass)
        self.last_table = npass
        return count

    def expect_table(self, npass):
        settings, origin, top, count = self.tables[npass]
        self.lines.append("E %d %d %d %d" % (npass, settings.gri, settings.frac, signed64(origin)))
        for i in range(8):
            if i < len(top):
                o, h, e = top[i]
                self.lines.append("Q 1 %d %d %d" % (h, o, e))
            else:
                self.lines.append("Q 0 0 0 0")

    def handoff(self, npass, peak, slot, lead, table_pass, done=True):
        now = 16 * (self.m - 1) % WRAP
        settings, origin, top, count = self.tables.get(table_pass, (None, 0, [], 0))
        self.lines.append("H %d %d %d %d" % (npass, peak, slot, lead))
        ok = done and npass == table_pass and peak < len(top)
        if not ok:
            self.lines.append("A 0 %d 0 0 0 0" % slot)
            return None
        o, h, _ = top[peak]
        start = project(origin, o, settings.g_q32, now, lead)
        ca = settings.codes[2] if h else settings.codes[0]
        cb = settings.codes[3] if h else settings.codes[1]
        self.lines.append("A 1 %d %d %d %d %d" % (slot, signed64(start >> 32), start & 0xFFFFFFFF,
                                                  ca, cb))
        return start

    def handoff_with_strobe(self, start, stop, rearm, npass, peak, slot, lead, table_pass, done):
        """A handoff accepted at the edge that also takes the strobes."""
        self.lines.append("HK %d %d %d" % (start, stop, rearm))
        self.handoff(npass, peak, slot, lead, table_pass, done)

    def beat_with_strobe(self, delay, start=0, stop=0, rearm=0):
        """One beat and a strobe delay cycles later (0: in the beat's own cycle)."""
        x0, x1 = self.sample(self.m)
        self.lines.append("BK %d %d %d %d %d %d %d %d %d" % (delay, start, stop, rearm, self.m,
                                                           x0[0], x0[1], x1[0], x1[1]))
        restart = bool(start) and self.pending.accepted(self.depth)
        halt = restart or (bool(stop) and not start)
        if self.epoch is not None and not (delay == 0 and halt):
            before = self.pass_count
            self.epoch[1].append((self.m, x0, x1))
            self.check_accumulation()
            # A restart or stop up to the launch (four cycles after the last beat, seven with the
            # nulling product) drops the pass uncounted
            if self.pass_count != before and halt and delay <= 4 + self.fold_delay:
                del self.tables[self.pass_count]
                self.pass_count -= 1
        self.m += 1
        if restart:
            self.epoch = (self.pending, [], [])
        elif halt:
            self.epoch = None

    def write(self, path):
        os.makedirs(os.path.dirname(path), exist_ok=True)
        with open(path, "w") as fh:
            fh.write("\n".join(self.lines) + "\nX\n")


class Station:
    """A pulse train on the 62.5 kHz grid: pulses of the template shape, coded per group."""

    def __init__(self, settings, t0, amp, code_set, phase, span=3_000_000):
        self.s, self.t0, self.amp, self.code_set = settings, t0, amp, code_set
        self.phase = phase
        interval = 2 * settings.g_q32
        self.events = {}
        taps, _ = MODES[settings.mode]
        for r in range(0, 4000):
            for g in range(2):
                for p in range(settings.pulses):
                    pos = (t0 << 36) + r * interval + g * settings.g_q32 + ((p * settings.spacing) << 32)
                    m0 = (pos + (1 << 35)) >> 36
                    code = settings.codes[2 * code_set + g]
                    sign = -1 if (code >> p) & 1 else 1
                    for k in range(taps):
                        self.events[m0 + k] = (sign, k)
            if (r + 1) * (interval >> 36) > span:
                break

    def value(self, m, loop):
        if m not in self.events:
            return 0.0, 0.0
        sign, k = self.events[m]
        re, im = self.s.taps[k]
        rot = (1, 0) if loop == 0 else self.phase
        a = self.amp * sign / 32768.0
        return a * (re * rot[0] - im * rot[1]), a * (re * rot[1] + im * rot[0])


def template(rng, taps=16):
    out = []
    for k in range(16):
        if k < taps:
            env = np.sin(np.pi * (k + 0.5) / taps)
            out.append((int(20000 * env) + rng.randrange(-500, 500), rng.randrange(-3000, 3000)))
        else:
            out.append((rng.randrange(-30000, 30000), rng.randrange(-30000, 30000)))
    return out


def settings_for(rng, mode, gri, frac, folds=16, pulses=8, spacing=250):
    taps, _ = MODES[mode]
    codes = [rng.randrange(1 << 16) for _ in range(4)]
    return Settings(mode, gri, frac, folds, pulses, spacing, codes, template(rng, taps))


# Scenarios -------------------------------------------------------------------------------------

def sc_fold(sc):
    """Fold, fractional L, write-on-first from stale banks, swap under load, freeze and re-arm."""
    rng = sc.rng
    a = settings_for(rng, 0, 1200, 0x9000_0000, folds=16, pulses=4, spacing=250)
    sc.config(a)
    sc.strobe(start=1)
    sc.beats(accumulation_length(a) * 2 + 37)
    sc.wait_done(1)
    # Second accumulation ended while frozen: the table must still be pass 1
    sc.beats(accumulation_length(a) + 5)
    sc.lines.append("D 40000")
    sc.lines.append("T")
    sc.expect_table(1)
    b = settings_for(rng, 0, 2011, 0x5555_5555, folds=17, pulses=8, spacing=250)
    sc.stations = [Station(b, 60, 9000, 1, (0, 1))]
    sc.config(b)
    sc.strobe(start=1, rearm=1)
    sc.beats(accumulation_length(b) + 3)
    sc.wait_done(sc.pass_count)
    sc.strobe(rearm=1)
    sc.beats(accumulation_length(b))
    sc.wait_done(sc.pass_count)


def sc_modes(sc):
    rng = sc.rng
    # Fold lengths 250, 249 and 251 put the wrap at every alignment of a four-entry read
    for mode, folds, gri, frac in ((1, 33, 1993, 0x1000_0000), (2, 64, 1985, 0xF000_0000),
                                   (3, 20, 2001, 0), (0, 16, 1985, 0x0000_0001)):
        s = settings_for(rng, mode, gri, frac, folds=folds,
                         pulses=rng.choice([1, 5, 8, 16]), spacing=100)
        sc.stations = [Station(s, rng.randrange(200), 8000, rng.randrange(2), (1, 0))]
        sc.config(s)
        sc.strobe(start=1, rearm=1)
        sc.beats(accumulation_length(s) + 1)
        sc.wait_done(sc.pass_count)


class Plateau:
    """Two equal adjacent samples once per fold interval, zero elsewhere."""

    def __init__(self, settings, t0, value):
        self.s, self.t0, self.value_ = settings, t0, value

    def value(self, m, loop):
        lint, lfrac, _ = self.s.fold_len
        length = lint + lfrac / 2.0**35
        pos = (m - self.t0) % length
        if pos < 2.0:
            return (self.value_, -self.value_ // 2) if loop == 0 else (0, self.value_)
        return 0.0, 0.0


def sc_ties(sc):
    """Equal energies: plateaus decide local maxima, and equal peaks sort by offset and code set."""
    rng = sc.rng
    sc.noise = 0
    for gri, frac in ((1600, 0), (1999, 0)):
        s = settings_for(rng, 0, gri, frac, folds=16, pulses=1, spacing=100)
        s.taps = [(16384, 0)] + [(0, 0)] * 15
        s.codes = [0, 0, 0, 0]
        sc.stations = [Plateau(s, 1000 + rng.randrange(50), 1000)]
        sc.config(s)
        sc.strobe(start=1, rearm=1)
        sc.beats(accumulation_length(s) + 1)
        npass = sc.pass_count
        _, _, top, count = sc.tables[npass]
        energies = [e for _, _, e in top]
        assert len(set(energies)) < len(energies), top
        sc.wait_done(npass)


def sc_overrun(sc):
    """Accumulations that complete while a pass runs are dropped; the table matches its origin."""
    rng = sc.rng
    a = settings_for(rng, 0, 130, 0x4000_0000, folds=16, pulses=8, spacing=10)
    sc.stations = [Station(a, 3, 9000, 0, (1, 0))]
    sc.config(a)
    sc.strobe(start=1)
    first = sc.pass_count + 1
    sc.beats(accumulation_length(a) * 30)
    sc.wait_done(first)
    sc.strobe(rearm=1)
    sc.beats(accumulation_length(a) * 12)
    sc.lines.append("W")
    later = [n for n in sc.tables if n > first]
    sc.lines.append("L %d" % len(later))
    for n in later:
        sc.expect_table(n)


def sc_restart(sc):
    rng = sc.rng
    a = settings_for(rng, 0, 1700, 0x1234_5678, folds=16, pulses=8, spacing=200)
    sc.config(a)
    sc.strobe(start=1)
    sc.beats(accumulation_length(a) + 200)
    # Pass 1 is running now; restart with new settings aborts it
    b = settings_for(rng, 0, 1950, 0x8000_0000, folds=16, pulses=6, spacing=300)
    sc.stations = [Station(b, 100, 9000, 0, (0, -1))]
    sc.config(b)
    sc.strobe(start=1)
    sc.pass_count = 1  # pass 1 was launched and aborted
    sc.lines.append("N")
    sc.beats(accumulation_length(b) + 2)
    sc.wait_done(2)
    # Stop in mid-pass: busy falls, the table stays
    sc.strobe(rearm=1)
    sc.beats(accumulation_length(b) + 50)
    sc.strobe(stop=1)
    sc.lines.append("D 30000")
    sc.lines.append("I")
    sc.lines.append("N")
    sc.lines.append("T")
    sc.expect_table(2)


def sc_refuse(sc):
    rng = sc.rng
    a = settings_for(rng, 0, 1500, 0x4000_0000, folds=16, pulses=8, spacing=200)
    sc.config(a)
    sc.strobe(start=1)
    sc.beats(300)
    bad = [
        settings_for(rng, 0, 8 * sc.depth, 1, folds=16, pulses=8, spacing=200),
        settings_for(rng, 0, 120, 0, folds=16, pulses=1, spacing=200),
        settings_for(rng, 0, 1400, 0, folds=16, pulses=8, spacing=200),
    ]
    for s in bad:
        sc.config(s)
        assert sc.strobe(start=1) is False
        sc.lines.append("F 1")
        sc.beats(50)
    edge = settings_for(rng, 0, 8 * sc.depth, 0, folds=16, pulses=8, spacing=200)
    assert edge.accepted(sc.depth)
    sc.beats(accumulation_length(a) - 450)
    sc.wait_done(1)
    sc.config(edge)
    sc.strobe(start=1, rearm=1)
    sc.lines.append("F 0")
    sc.beats(accumulation_length(edge) + 1)
    sc.wait_done(2)


def sc_handoff(sc):
    rng = sc.rng
    sc.noise = 0
    a = settings_for(rng, 0, 1990, 0x6000_0000, folds=16, pulses=8, spacing=240)
    sc.stations = [Station(a, 77, 12000, 0, (1, 0))]
    sc.config(a)
    # Before any pass: done is 0, so refused
    sc.beats(5)
    sc.handoff(0, 0, 3, 2000, 0, done=False)
    sc.strobe(start=1)
    sc.beats(accumulation_length(a) + 4)
    sc.wait_done(1)
    _, origin, top, count = sc.tables[1]
    assert top[0][1] == 0
    for lead in (0, 2000, 100000, 12345678):
        start = sc.handoff(1, 0, 5, lead, 1)
        # The projected start must land on the station's A group within one fold entry
        lint, lfrac, _ = a.fold_len
        length = lint + lfrac / 2.0**35
        entry = ((start / 2.0**32 + FE_ACQ_DELAY) / 16 - 77) % length
        assert min(entry, length - entry) <= 1.0, entry
        sc.beats(rng.randrange(1, 300))
    # A lead that puts now + lead exactly on a projected start
    now = 16 * (sc.m - 1)
    base = (origin + 16 * top[1][0]) << 32
    step = 8 * a.g_q32
    k = -((base - ((now + 1000) << 32)) // step)
    exact = base + k * step
    assert exact & 0xFFFFFFFF == 0
    sc.handoff(1, 1, 6, (exact >> 32) - now, 1)
    sc.handoff(1, 7, 6, 0, 1)
    sc.handoff(2, 0, 8, 2000, 1)          # stale pass
    sc.handoff(0, 0, 9, 2000, 1)
    sc.strobe(rearm=1)
    sc.handoff(1, 0, 10, 2000, 1, done=False)  # re-armed: not frozen
    sc.beats(accumulation_length(a) + 3)
    sc.wait_done(2)
    sc.handoff(1, 0, 11, 2000, 2)          # stale after a new pass
    sc.handoff(2, 0, 12, 500, 2)
    # Restart leaves the table and the handoff alone
    b = settings_for(rng, 0, 1500, 0, folds=16, pulses=1, spacing=200)
    sc.stations = [Station(b, 33, 12000, 1, (0, 1))]
    sc.config(b)
    sc.strobe(start=1)
    sc.beats(20)
    sc.handoff(2, 1, 13, 70000, 2)
    # A single pulse per group leaves fewer than eight maxima: the empty peaks are refused
    sc.strobe(rearm=1)
    sc.beats(accumulation_length(b) + 2)
    npass = sc.pass_count
    count = sc.wait_done(npass)
    assert count < 8, count
    sc.handoff(npass, count, 14, 2000, npass)
    sc.handoff(npass, 7, 15, 2000, npass)
    sc.handoff(npass, count - 1, 16, 2000, npass)


def sc_reset(sc):
    rng = sc.rng
    a = settings_for(rng, 0, 1800, 0xC000_0000, folds=16, pulses=8, spacing=200)
    sc.config(a)
    sc.strobe(start=1)
    sc.beats(accumulation_length(a) + 100)
    # Reset in mid-pass, then a start, a handoff and a beat in the first cycle after reset
    b = a
    sc.stations = [Station(b, 20, 9000, 1, (1, 0))]
    sc.lines.append("Z 7")
    sc.epoch = None
    sc.pass_count = 0
    sc.tables = {}
    x0, x1 = sc.sample(sc.m)
    sc.lines.append("Y %d %d %d %d %d" % (sc.m, x0[0], x0[1], x1[0], x1[1]))
    sc.m += 1
    sc.lines.append("A 0 1 0 0 0 0")
    sc.lines.append("N")
    sc.epoch = (b, [], [])
    sc.beats(accumulation_length(b) + 2)
    sc.wait_done(1)


def sc_full(sc):
    rng = sc.rng
    a = settings_for(rng, 0, 131000, 0, folds=16, pulses=8, spacing=1000)
    sc.stations = [Station(a, 4000, 3000, 1, (0, 1))]
    sc.config(a)
    sc.strobe(start=1)
    sc.beats(accumulation_length(a))
    sc.lines.append("M 1100000")
    sc.wait_done(1)


def sc_race(sc):
    """REARM and handoffs around a pass end, START and STOP between a last beat and its launch."""
    rng = sc.rng
    a = settings_for(rng, 0, 1000, 0, folds=16, pulses=2, spacing=300)
    sc.stations = [Station(a, 40, 9000, 0, (1, 0))]
    acc = accumulation_length(a)
    sc.config(a)
    sc.strobe(start=1)
    # The testbench measures this pass from its launch to done_evt
    sc.beats(acc)
    sc.wait_done(sc.pass_count)
    frozen = sc.pass_count
    slot = 0

    def next_slot():
        nonlocal slot
        slot = (slot + 1) % 32
        return slot

    # A handoff taken in the REARM's own cycle still sees the frozen table
    sc.handoff_with_strobe(0, 0, 1, frozen, 0, next_slot(), 2000, frozen, done=True)
    sc.lines.append("N")

    # Without a pass end: a handoff taken 1 to 6 edges after the REARM of a frozen table is refused
    for n in range(6):
        sc.beats(acc)
        frozen = sc.pass_count
        sc.wait_done(frozen)
        sc.strobe(rearm=1)
        sc.lines.append("D %d" % n)
        sc.handoff(frozen, 0, next_slot(), 2000, frozen, done=False)
        sc.lines.append("N")
        sc.lines.append("T")
        sc.expect_table(frozen)

    # With a pass end: the REARM at j cycles from the edge at which the next pass ends (j = 0 is that
    # edge), the handoff taken n cycles after the REARM's edge plus one
    sc.beats(acc)
    frozen = sc.pass_count
    sc.wait_done(frozen)
    cases = ((-3, 0, 1), (-3, 2, 1), (-3, 3, 1), (-1, 0, 1), (-1, 1, 1), (0, 0, 1), (0, 0, 0),
             (0, 1, 1), (1, 0, 1), (-2, 5, 0), (1, 3, 0))
    for j, n, name_new in cases:
        sc.beats(acc)
        new = sc.pass_count
        sc.lines.append("S %d" % j)
        sc.lines.append("D %d" % n)
        # Accepted at edge F + j + 1 + n for the pass end at edge F; done is seen from F + 1
        written = j <= 0
        done_then = written and j + 1 + n >= 1
        table_then = new if done_then else frozen
        npass = new if name_new else frozen
        sc.handoff(npass, 0, next_slot(), 2000, table_then, done=done_then)
        sc.lines.append("D 100")
        sc.lines.append("T")
        if written:
            sc.expect_table(new)
            sc.handoff(new, 0, next_slot(), 2000, new)
            sc.handoff(frozen, 0, next_slot(), 2000, new)
            frozen = new
        else:
            sc.lines.append("N")
            sc.expect_table(frozen)
            sc.handoff(frozen, 0, next_slot(), 2000, frozen, done=False)
            sc.beats(acc)
            frozen = sc.pass_count
            sc.wait_done(frozen)

    # START and STOP from the last beat's cycle to one cycle after the launch (delay 5, or 8 with
    # the nulling product)
    last = 5 + sc.fold_delay
    sc.strobe(rearm=1)
    for delay in range(last + 1):
        sc.beats(acc - 1)
        sc.beat_with_strobe(delay, start=1)
        sc.lines.append("P %d" % sc.pass_count)
        sc.lines.append("N")
    sc.beats(acc)
    sc.wait_done(sc.pass_count)
    sc.strobe(rearm=1)
    # A refused START one cycle after the last beat, or at the launch, drops nothing
    sc.config(settings_for(rng, 0, 100, 0, folds=16, pulses=2, spacing=300))
    for delay in (1, last - 1):
        sc.beats(acc - 1)
        sc.beat_with_strobe(delay, start=1)
        sc.lines.append("F 1")
        sc.lines.append("P %d" % sc.pass_count)
        sc.wait_done(sc.pass_count)
        sc.strobe(rearm=1)
    sc.config(a)
    for delay in range(last + 1):
        sc.beats(acc - 1)
        sc.beat_with_strobe(delay, stop=1)
        sc.lines.append("P %d" % sc.pass_count)
        sc.lines.append("D 3000")
        sc.lines.append("I")
        sc.lines.append("N")
        sc.strobe(start=1)
    sc.beats(acc)
    sc.wait_done(sc.pass_count)


def sc_race_e(sc):
    """The race scenario in the build with the E channel, where the launch comes three cycles
    later and the loops fold through the identity marker."""
    sc.fold_delay = 3
    sc_race(sc)


def sc_full_modes(sc):
    """Full depth in SUM8 and SUM4: the pass time against the specification's limit."""
    rng = sc.rng
    for mode in (1, 2):
        a = settings_for(rng, mode, 131000, 0, folds=16, pulses=8, spacing=1000)
        sc.stations = [Station(a, 4000, 3000, 1, (0, 1))]
        sc.config(a)
        sc.strobe(start=1, rearm=1)
        sc.beats(accumulation_length(a))
        sc.lines.append("M 1100000")
        sc.wait_done(sc.pass_count)


def random_matrix(rng, m_last, big=False):
    """A matrix that is not the identity; big puts its entries at the limits."""
    if big:
        diag = (32767, 32767, rng.randrange(32768))
        off = ((32767, -32768), (-32768, 32767), (rng.choice((-32768, 32767)), -32768))
    else:
        diag = tuple(rng.randrange(32768) for _ in range(3))
        off = tuple((rng.randrange(-32768, 32768), rng.randrange(-32768, 32768)) for _ in range(3))
    return Matrix(ident=0, sat=0, m_last=m_last, k=rng.randrange(16), diag=diag, off=off)


def sc_null(sc):
    """The nulling product: identity from reset, chosen matrices at the choice boundary, a matrix
    published in mid-accumulation, a saturated matrix, clamped results and the identity again."""
    rng = sc.rng
    sc.e_chan = True
    a = settings_for(rng, 0, 1200, 0x9000_0000, folds=16, pulses=4, spacing=250)
    sc.stations = [Station(a, 60, 6000, 0, (1, 0))]
    sc.interferer = (3000, 0.0137, ((1.0, 0.0), (0.6, -0.5), (-0.8, 0.3)))
    acc = accumulation_length(a)
    sc.config(a)

    def run(mid=None):
        sc.strobe(start=1, rearm=1)
        if mid is None:
            sc.beats(acc + 1)
        else:
            sc.beats(acc // 2)
            sc.publish(mid)
            sc.beats(acc - acc // 2 + 1)
        sc.wait_done(sc.pass_count)

    # The identity marker after reset folds the loops raw
    run()
    # Exactly at the boundary the current matrix is taken, one above it the previous one
    sc.publish(random_matrix(rng, 4 * sc.m - 65))
    run()
    sc.publish(random_matrix(rng, 4 * sc.m - 64))
    run()
    # A matrix published in mid-accumulation waits for the next one
    sc.publish(random_matrix(rng, 4 * sc.m - 100))
    run(mid=random_matrix(rng, 4 * sc.m - 100))
    run()
    # Saturated: raw; entries at their limits with a strong interferer: every clamp
    sat = random_matrix(rng, 4 * sc.m - 1000)
    sat.sat = 1
    sc.publish(sat)
    run()
    sc.interferer = (12000, 0.0137, ((1.0, 0.0), (0.9, -0.4), (-0.7, 0.7)))
    sc.publish(random_matrix(rng, 4 * sc.m - 1000, big=True))
    run()
    # The identity marker as NULL_MODE OFF publishes it
    sc.publish(Matrix(ident=1, m_last=4 * sc.m - 1000))
    run()
    # Sample indices past 2^30 wrap the choice's 32-bit arithmetic
    sc.m += (1 << 30) - 2000
    sc.interferer = (3000, 0.0137, ((1.0, 0.0), (0.6, -0.5), (-0.8, 0.3)))
    sc.publish(random_matrix(rng, 4 * sc.m - 65))
    run()



def sc_origin(sc):
    """Handoffs of tables whose origin lies before sample 0 or whose beats wrap the index."""
    rng = sc.rng
    sc.noise = 0
    # A START ahead of the first beat folds from beat 0: the origin is sample -43
    sc.m = 0
    a = Settings(0, 208, 0, 16, 1, 0, [rng.randrange(1 << 16) for _ in range(4)],
                 [(16384, 0)] + [(0, 0)] * 15)
    sc.stations = [Station(a, 1, 12000, 0, (1, 0))]
    sc.config(a)
    sc.strobe(start=1)
    sc.beats(accumulation_length(a) + 2)
    count = sc.wait_done(1)
    _, origin, top, _ = sc.tables[1]
    assert signed64(origin) == -FE_ACQ_DELAY and top[0][0] == 1 and top[0][1] == 0, top
    for lead in (2200, 2717, 3200):
        start = sc.handoff(1, 0, 4, lead, 1)
        # One fold interval at most after now + lead, on the station's grid
        target = (16 * (sc.m - 1) + lead) << 32
        assert 0 <= start - target < 2 * a.g_q32, (start, target)
        assert ((start >> 32) - (-FE_ACQ_DELAY + 16)) % 416 == 0, start
        sc.beats(rng.randrange(1, 40))
    for peak in range(1, min(count, 8)):
        sc.handoff(1, peak, 5, rng.randrange(2200, 3201), 1)
    # Beats from 2^60 - 3 on: the origin is 2^64 - 91 and now wraps to 0 at beat 2^60
    b = Settings(0, 1000, 0x8000_0000, 16, 2, 300, [rng.randrange(1 << 16) for _ in range(4)],
                 template(rng))
    sc.m = (1 << 60) - 3
    sc.stations = [Station(b, sc.m + 2, 12000, 1, (0, 1))]
    sc.config(b)
    sc.strobe(start=1, rearm=1)
    sc.beats(accumulation_length(b) + 3)
    npass = sc.pass_count
    count = sc.wait_done(npass)
    _, origin, top, _ = sc.tables[npass]
    assert signed64(origin) == -91 and top[0][0] == 2 and 16 * (sc.m - 1) % WRAP < 1 << 20, top
    for peak in range(min(count, 8)):
        sc.handoff(npass, peak, 6, rng.randrange(0, 1 << 24), npass)
    # Stopped, then a beat from before the table's first starts, so now + lead does not pass them
    sc.strobe(stop=1)
    sc.m = (1 << 60) - 10
    sc.beats(1)
    for peak in range(min(count, 8)):
        sc.handoff(npass, peak, 7, rng.randrange(0, 50), npass)


def sweep_settings(rng, mode, length):
    """Settings of a fold length with a random GRI and fraction that round up to it."""
    if rng.randrange(3) == 0:
        gri, frac = 8 * length, 0
    else:
        gri = 8 * (length - 1) + rng.randrange(8)
        frac = rng.randrange(1 if gri > 8 * (length - 1) else 2, 1 << 32)
        if rng.randrange(4) == 0:
            frac = 0 if gri > 8 * (length - 1) else 1
    pulses = rng.randrange(1, 4)
    spacing = rng.randrange(16, gri // 3)
    s = settings_for(rng, mode, gri, frac, folds=16, pulses=pulses, spacing=spacing)
    assert s.fold_len[2] == length and s.accepted(1 << 17), (length, gri, frac)
    return s


def sweep(sc, modes, lengths):
    """One pass for each mode and fold length: every table against the model, no chunk gaps."""
    rng = sc.rng
    for mode in modes:
        for length in lengths:
            s = sweep_settings(rng, mode, length)
            sc.stations = [Station(s, sc.m + rng.randrange(length), 8000, rng.randrange(2),
                                   (1, 0), span=20 * length)]
            sc.config(s)
            sc.strobe(start=1, rearm=1)
            sc.beats(accumulation_length(s) + 1)
            sc.wait_done(sc.pass_count)


def sc_sweep(sc):
    """Every fold length of a 256-entry fold in SUM4, SUM8 and SUM16."""
    sweep(sc, (2, 1, 0), range(16, 257))


def sc_sweep_long(sc):
    """Fold lengths up to the layout build's depth of 1,024 in SUM4, SUM8 and SUM16."""
    lengths = sorted(set(range(257, 1025, 53)) | {511, 512, 513, 514, 1021, 1022, 1023, 1024})
    sweep(sc, (2, 1, 0), lengths)


SCENARIOS = {
    "fold": (sc_fold, 256),
    "modes": (sc_modes, 256),
    "restart": (sc_restart, 256),
    "ties": (sc_ties, 256),
    "overrun": (sc_overrun, 256),
    "refuse": (sc_refuse, 256),
    "handoff": (sc_handoff, 256),
    "reset": (sc_reset, 256),
    "full": (sc_full, 16384),
    "race": (sc_race, 256),
    "full_modes": (sc_full_modes, 16384),
    "null": (sc_null, 256),
    "race_e": (sc_race_e, 256),
    "origin": (sc_origin, 256),
    "sweep": (sc_sweep, 256),
    "sweep_long": (sc_sweep_long, 1024),
}


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--test", required=True, choices=sorted(SCENARIOS))
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--out", required=True)
    args = ap.parse_args()
    fn, depth = SCENARIOS[args.test]
    fast = ("full", "full_modes", "overrun", "sweep", "sweep_long")
    sc = Scenario(args.test, depth, args.seed, gap=4 if args.test in fast else 6)
    fn(sc)
    sc.write(args.out)
    for note in sc.notes:
        print(note)


if __name__ == "__main__":
    main()
