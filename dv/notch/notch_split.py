#!/usr/bin/env python3
"""Carrier TOA bias of the top-level notch sweep, split into its parts (unit section "Verification").

The top-level test top_notch_sweep steps a CW tone (84, 88, 112, 116 kHz) across four adapting
notches while a slot tracks. Here the same signals go through the bit-accurate DC removal and
notch bank, then a floating-point front end and the slot's 64-tap template. For each group the
phase of the combined point 8 against the clean station is turned into ns and split by replaying
the station and the tone through float sections with the recorded frequencies:
  dispersion the pulse through frozen notches against one phase correction at 100 kHz,
  curvature  what the report's curvature term and stack correction take off it, in float from the
             latched coefficients,
  report     reported phase delay against the float value of its rule for the latched coefficients,
  moving     the notches moving inside the group,
  leak       the tone that passes the notches,
  rest       DC removal, rounding and noise.
Needs numpy.
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import notch_model as nm  # noqa: E402

NAME = "notch_split"
GRI = 4240
SPACING = 320
PULSES = 8
AMP = 6000.0
BEARING = math.pi / 4
TONE_AMP = 3000.0
TONE_BEARING = 0.3
SIGMA = 30.0
CODES = (0x00AC, 0x0006)
STEPS = (84000, 88000, 112000, 116000)
WIDTH = 6
STEP = 9
PER = 24
FIRST = 30000
TONE_START = FIRST + 8 * GRI
GROUPS = 8 + 4 * PER + 1
N = FIRST + GROUPS * GRI + 2000
# Publication 4,096 cycles after the report's sample at DIV 32, and the group's first window
# reaching tracking about 300 samples after its tracking point
PUBLISH = 128
LATCH = 300
BIAS_TARGET = 5.0
LEAK_LIMIT = 1.0
DISPERSION_LIMIT = 1.0
R = 1 - 2.0**-(WIDTH + 3)


def envelope(x):
    x = np.asarray(x, float)
    r = x / 65.0
    return np.where((x > 0) & (x < 500), r * r * np.exp(2 - 2 * r), 0.0)


def signals():
    t = np.arange(N, dtype=float)
    station = [np.zeros(N), np.zeros(N)]
    for k in range(GROUPS):
        code = CODES[k & 1]
        for p in range(PULSES):
            tp = FIRST + k * GRI + p * SPACING
            lo, hi = tp - 30, tp + 480
            x = t[lo:hi] - tp
            sign = -1.0 if (code >> p) & 1 else 1.0
            v = sign * AMP * envelope(x + 30) * np.cos(2 * math.pi * x / 10)
            station[0][lo:hi] += v * math.cos(BEARING)
            station[1][lo:hi] += v * math.sin(BEARING)
    tone = [np.zeros(N), np.zeros(N)]
    for i, f in enumerate(STEPS):
        lo, hi = TONE_START + i * PER * GRI, TONE_START + (i + 1) * PER * GRI
        v = TONE_AMP * np.cos(2 * math.pi * f * t[lo:hi] * 1e-6)
        tone[0][lo:hi] = v * math.cos(TONE_BEARING)
        tone[1][lo:hi] = v * math.sin(TONE_BEARING)
    rng = np.random.default_rng(41)
    adc = [np.clip(np.rint(station[l] + tone[l] + rng.normal(0, SIGMA, N)), -32768, 32767).astype(int)
           for l in range(2)]
    return station, tone, adc


def run_bank(adc):
    """DC removal (shift 10) and the notch bank; frequencies used by every sample, reports, outputs."""
    code = [int(round((h + 300) / 1e6 * 65536)) for h in STEPS]
    words = [[(1 | (WIDTH << 4) | (255 << 8) | (code[i] << 16)) if i < 4 else 0 for i in range(8)]
             for _ in range(2)]
    bank = nm.Bank()
    acc = [0, 0]
    out = np.zeros((2, N))
    used = np.zeros((2, 4, N), dtype=np.int64)
    for n in range(N):
        xs = []
        for l in range(2):
            x = int(adc[l][n])
            xs.append(nm.sat(x - ((acc[l] + (1 << 15)) >> 16), 16))
            acc[l] += ((x << 16) - acc[l]) >> 10
        for l in range(2):
            for i in range(4):
                used[l, i, n] = bank.sections[l][i].f
        out[:, n] = bank.sample(xs[0], xs[1], 1, STEP, words)
    return used, bank.reports, out


def replay(x, cosines):
    """Float full-depth sections with a cosine per sample, in cascade."""
    y = np.array(x, float)
    for c in cosines:
        s1 = s2 = 0.0
        out = np.empty_like(y)
        for n in range(len(y)):
            q = -2 * c[n] * (1 - R) * s1 + (1 - R * R) * s2
            out[n] = y[n] + q
            s = y[n] + 2 * c[n] * s1 - s2 + q
            s2 = s1
            s1 = s
        y = out
    return y


def section_response(c, f):
    z = np.exp(-2j * math.pi * f)
    return (1 - 2 * c * z + z * z) / (1 - 2 * R * c * z + R * R * z * z)


def section_phase(c, f):
    return np.angle(section_response(c, f))


def exact_phase(cosines, curvature=False):
    """Phase delay of the float cascade at 100 kHz in samples, with the report's curvature term
    and the stack correction over the gated notches."""
    total = 0.0
    sums = np.zeros(4)
    single = 0.0
    lo, hi = nm.gate_bounds(WIDTH)
    for c in cosines:
        centre = section_phase(c, 0.1)
        total += centre
        if curvature:
            upper = section_response(c, 0.1 + 2.0**-11)
            lower = section_response(c, 0.1 - 2.0**-11)
            side = np.angle(upper) + np.angle(lower)
            total += nm.CURVE_WEIGHT / 8 * (side - 2 * centre)
            terms = np.array([centre / (2 * math.pi), (np.angle(upper) - np.angle(lower)) / (2 * math.pi),
                              (side - 2 * centre) / (2 * math.pi),
                              np.log2(abs(upper)) - np.log2(abs(lower))])
            if lo <= round(c * 32768) <= hi:
                sums += terms
                single += nm.stack_float(terms)
    if curvature:
        total += (nm.stack_float(sums) - single) * 2 * math.pi
    return -total / (2 * math.pi * 0.1)


def front_end():
    cic = [1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1]
    half = [15, 37, 40, -30, -216, -485, -693, -601, 21, 1260, 2958, 4727, 6068, 6566]
    fir = [half[j if j < 14 else 26 - j] for j in range(27)]
    g = np.zeros(13 + 4 * 26)
    for j in range(27):
        for i in range(13):
            g[4 * j + i] += fir[j] * cic[i]
    return g / g.sum()


FE = front_end()
CENTRE = (len(FE) - 1) // 2
MIX = np.exp(-2j * math.pi * np.arange(N) / 10)
TEMPLATE = np.array([sum(FE[i] * envelope(4.0 * j - (i - CENTRE)) for i in range(len(FE))) for j in range(64)])


def baseband(y):
    return np.convolve(y * MIX, FE)[CENTRE:CENTRE + N]


def group_point(z, k, rotation):
    code = CODES[k & 1]
    total = 0
    for p in range(PULSES):
        sign = -1.0 if (code >> p) & 1 else 1.0
        tp = FIRST + k * GRI + p * SPACING
        idx = tp - 30 + 4 * np.arange(64)
        for l in range(2):
            weight = math.cos(BEARING) if l == 0 else math.sin(BEARING)
            total += sign * weight * rotation[l] * np.sum(TEMPLATE * z[l][idx])
    return total


def rotation(delay16):
    alpha = ((delay16 * 6710886 + (1 << 25)) >> 26) & 0xFFFF
    return np.exp(2j * math.pi * alpha / 65536.0)


def main():
    station, tone, adc = signals()
    used, reports, out = run_bank(adc)
    cos_used = [[np.array([nm.cos_q15(int(f) >> 16) for f in used[l, i]]) / 32768.0 for i in range(4)]
                for l in range(2)]
    z_clean = [baseband(station[l]) for l in range(2)]
    z_station = [baseband(replay(station[l], cos_used[l])) for l in range(2)]
    z_tone = [baseband(replay(tone[l], cos_used[l])) for l in range(2)]
    z_full = [baseband(out[l]) for l in range(2)]
    z_both = [z_station[l] + z_tone[l] for l in range(2)]

    def error_ns(y, ref):
        return -np.angle(y / ref) / (2 * math.pi) * 10000.0

    parts = {}
    for k in range(8, GROUPS - 1):
        latch = FIRST + k * GRI + LATCH
        n_rep, rep = [(n, d) for n, d in reports if n + PUBLISH <= latch][-1]
        reported = [rotation(rep["phase_delay0"]), rotation(rep["phase_delay1"])]
        latched = [[nm.cos_q15(int(used[l, i, n_rep + 1]) >> 16) / 32768.0 for i in range(4)] for l in range(2)]
        exact = [np.exp(2j * math.pi * exact_phase(latched[l]) / 10) for l in range(2)]
        seen = [np.exp(2j * math.pi * exact_phase(latched[l], True) / 10) for l in range(2)]
        lo, hi = FIRST + k * GRI - 6000, FIRST + k * GRI + PULSES * SPACING + 800
        z_frozen = []
        for l in range(2):
            y = np.zeros(N)
            y[lo:hi] = replay(station[l][lo:hi], [np.full(hi - lo, c) for c in latched[l]])
            z_frozen.append(baseband(y))
        ref = group_point(z_clean, k, [1, 1])
        e1 = error_ns(group_point(z_frozen, k, exact), ref)
        e1s = error_ns(group_point(z_frozen, k, seen), ref)
        e2 = error_ns(group_point(z_frozen, k, reported), ref)
        e3 = error_ns(group_point(z_station, k, reported), ref)
        e4 = error_ns(group_point(z_both, k, reported), ref)
        e5 = error_ns(group_point(z_full, k, reported), ref)
        parts[k] = (e1, e1s - e1, e2 - e1s, e3 - e2, e4 - e3, e5 - e4, e5)

    errors = 0
    print(f"{NAME}: settled means over the last third of each step, ns")
    print(f"{NAME}:   tone  dispersion  curvature  report  moving    leak    rest   total")
    for i, f in enumerate(STEPS):
        first = 8 + i * PER + PER * 2 // 3
        rows = [parts[k] for k in range(first, 8 + (i + 1) * PER)]
        m = np.mean(rows, axis=0)
        print(f"{NAME}: {f:6d} {m[0]:10.2f} {m[1]:10.2f} {m[2]:7.2f} {m[3]:7.2f} {m[4]:7.2f} {m[5]:7.2f} "
              f"{m[6]:7.2f}")
        if abs(m[4]) > LEAK_LIMIT:
            errors += 1
            print(f"FAIL {NAME}: tone {f} Hz: the tone leaking past the notches moves the carrier by {m[4]:.2f} ns")
        if abs(m[0] + m[1]) > DISPERSION_LIMIT:
            errors += 1
            print(f"FAIL {NAME}: tone {f} Hz: dispersion left by the report {m[0] + m[1]:.2f} ns")
        if abs(m[6]) > BIAS_TARGET:
            errors += 1
            print(f"FAIL {NAME}: tone {f} Hz: settled carrier TOA bias {m[6]:.2f} ns beyond {BIAS_TARGET} ns")
    worst_report = max(abs(p[2]) for p in parts.values())
    print(f"{NAME}: report against the float value of its rule, worst group {worst_report:.3f} ns")
    if worst_report > 0.5:
        errors += 1
        print(f"FAIL {NAME}: reported phase delay {worst_report:.3f} ns off its rule")
    print(f"PASS {NAME}" if errors == 0 else f"FAIL {NAME}: {errors} checks failed")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
