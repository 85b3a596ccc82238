#!/usr/bin/env python3
"""What the ECD fit reads through the notches, against the notch correction's share of Dw.

For each notch set we put the standard pulse through the cascade (floating point, the section
coefficients of the notch bank with its cosine table), the front end and the 64-tap template, take
the 16 delay points at their true place, project them on the phase of the tracking point and run
the two-pass fit of the ECD section in floating point. What the fit reads through the notches is
the reading less the reading without them. The correction of the ECD section is NS / 32 times the
loop-weighted group delay Dw (both loops carry the same notches here). For each weight set the
script takes the NS nearest the middle of the range of the reading over Dw, and the largest
residual it leaves as a share of Dw, and fails unless they match the table of the ECD section ("Notch correction").

Notch sets: one full notch on each guard-band edge of every width, both edges of a width, two and
eight notches stacked on one edge, the widths 0 to 3 stacked on one edge, the set of the widths 3
and 4 on both edges, notches between the guard band and the band limits, and random sets of up to
eight notches at random legal frequencies, widths and depths. The points come from the steady
state of the pulse train of the top-level tests (an A and a B group of 8 pulses with their codes,
summed with the codes removed), so the ringing of a narrow notch from one pulse into the next is
included. Needs numpy only.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import ecd_float as ef  # noqa: E402

NAME = "ecd_notch_fit"

# Guard band of the notch bank's unit section, per width
LOW = (3856, 4763, 5376, 5740, 5923, 6034, 6080, 6105)
HIGH = (9208, 8337, 7729, 7366, 7182, 7071, 7026, 7002)
F_MIN = 256
F_MAX = 32512
CURVE_STEP = 2.0**-11

# Pulse train of the top-level tests
GRI = 4240
SPACING = 320
PULSES = 8
CODES = (0x00AC, 0x0006)
PERIOD = 2 * GRI
FIRST = 1000

NS_SCALE = 32
NS_MIN = -64
NS_MAX = 63

# ECD section, "Notch correction": NS of each weight set and the residual it leaves, as a share
# of Dw, over every notch set
WEIGHTS = {
    "recommended": (3, 12, (45.0,), 1e-4),
    "plain 3-12": (3, 12, (), None),
}
EXPECTED = {"recommended": (7, 0.88), "plain 3-12": (34, 0.19)}
# the range of the reading over Dw, and the share of one full notch on its guard-band edge per width
EXPECTED_RANGE = {"recommended": (-0.66, 1.09), "plain 3-12": (0.89, 1.26)}
EXPECTED_EDGE = {
    "recommended": (0.87, 0.84, 0.68, 0.32, -0.03, -0.28, -0.46, -0.63),
    "plain 3-12": (1.00, 1.03, 1.08, 1.14, 1.16, 1.04, 0.99, 0.91),
}
TOLERANCE = 0.006

COS_TABLE = [int(math.floor(32767 * math.cos(2 * math.pi * j / 1024) + 0.5)) for j in range(257)]


def cos_q15(theta):
    u = theta if theta < 16384 else 32768 - theta
    j, p = divmod(u, 64)
    upper = COS_TABLE[min(j + 1, 256)]
    v = COS_TABLE[j] + (((upper - COS_TABLE[j]) * p + 32) >> 6)
    return v if theta < 16384 else -v


def response(notches, f):
    """Cascade response at f cycles per sample; notches are (frequency, width, depth)."""
    h = np.ones(np.shape(f), complex)
    z = np.exp(-2j * np.pi * np.asarray(f, float))
    for theta, width, depth in notches:
        rho = 1.0 - 2.0 ** -(width + 3)
        c = cos_q15(theta) / 32768.0
        g = (depth + 1) / 256.0
        den = 1 - 2 * rho * c * z + rho * rho * z * z
        num = 1 - 2 * c * z + z * z
        h = h * (den + g * (num - den)) / den
    return h


def group_delay(notches):
    """Group delay at 100 kHz in samples, as the report's phase slope across +-2^-11."""
    turns = np.angle(response(notches, np.array([0.1 + CURVE_STEP, 0.1 - CURVE_STEP]))) / (2 * np.pi)
    return -(turns[0] - turns[1]) / (2 * CURVE_STEP)


class Points:
    """Delay points of the code-removed pulse train through a notch set."""

    def __init__(self, model):
        self.model = model
        n = np.arange(PERIOD)
        self.starts = []
        train = np.zeros(PERIOD)
        for group in range(2):
            for pulse in range(PULSES):
                start = FIRST + group * GRI + pulse * SPACING
                sign = -1.0 if (CODES[group] >> pulse) & 1 else 1.0
                train += sign * ef.envelope((n - start) % PERIOD)
                self.starts.append((start, sign))
        fe = np.zeros(PERIOD)
        fe[:len(ef.FE)] = ef.FE
        self.base = np.fft.fft(train) * np.fft.fft(np.roll(fe, -ef.FE_HALF))
        self.freq = 0.1 + np.fft.fftfreq(PERIOD)
        self.taps = 4 * np.arange(len(model.h))

    def __call__(self, notches):
        sig = np.fft.ifft(self.base * response(notches, self.freq))
        x = np.zeros(ef.POINTS, complex)
        for start, sign in self.starts:
            for j in range(ef.POINTS):
                x[j] += sign * np.dot(self.model.h, sig[(start + self.taps + 4 * (j - 8)) % PERIOD])
        return x


def reading(x, w0, w1):
    y = np.real(x * np.exp(-1j * np.angle(x[8])))
    return float(ef.fit_many(y[None, :], w0, w1)[0])


def edge(side, width):
    return LOW[width] if side == "L" else HIGH[width]


def notch_sets(seed, count):
    sets = {}
    for w in range(8):
        for side in "LH":
            sets[f"{side}{w}"] = [(edge(side, w), w, 255)]
            sets[f"{side}{w} x2"] = [(edge(side, w), w, 255)] * 2
            sets[f"{side}{w} x8"] = [(edge(side, w), w, 255)] * 8
        sets[f"LH{w}"] = [(LOW[w], w, 255), (HIGH[w], w, 255)]
        sets[f"LH{w} x4"] = [(LOW[w], w, 255), (HIGH[w], w, 255)] * 4
        sets[f"L{w} d127"] = [(LOW[w], w, 127)]
        for f in (LOW[w] - 400, (LOW[w] + F_MIN) // 2, HIGH[w] + 400, 2 * HIGH[w]):
            if F_MIN <= f <= F_MAX:
                sets[f"{f}w{w}"] = [(f, w, 255)]
    sets["L0-3"] = [(LOW[w], w, 255) for w in range(4)]
    sets["H0-3"] = [(HIGH[w], w, 255) for w in range(4)]
    sets["LH3 LH4"] = [(LOW[4], 4, 255), (HIGH[4], 4, 255), (LOW[3], 3, 255), (HIGH[3], 3, 255)]
    rng = np.random.default_rng(seed)
    for i in range(count):
        notches = []
        for _ in range(int(rng.integers(1, 9))):
            w = int(rng.integers(0, 8))
            below = rng.random() < 0.5
            if rng.random() < 0.5:
                f = edge("L" if below else "H", w)
            elif below:
                f = int(rng.integers(F_MIN, LOW[w] + 1))
            else:
                f = int(rng.integers(HIGH[w], F_MAX + 1))
            depth = 255 if rng.random() < 0.5 else int(rng.integers(0, 256))
            notches.append((f, w, depth))
        sets[f"random {i}"] = notches
    return sets


def share(dw, seen):
    """NS nearest the middle of the range of seen / Dw, and the largest residual it leaves as a
    share of Dw."""
    ratio = seen / dw
    ns = int(np.clip(np.floor(NS_SCALE * (ratio.min() + ratio.max()) / 2 + 0.5), NS_MIN, NS_MAX))
    return ns, float(np.abs(ratio - ns / NS_SCALE).max())


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=200, help="number of random notch sets")
    parser.add_argument("--list", action="store_true", help="print every set")
    args = parser.parse_args()

    model = ef.Model()
    points = Points(model)
    weights = {name: model.weights(*cfg)[:2] for name, cfg in WEIGHTS.items()}
    clean = points([])
    base = {name: reading(clean, *w) for name, w in weights.items()}
    sets = notch_sets(args.seed, args.random)

    dw = np.array([group_delay(s) for s in sets.values()])
    seen = {name: np.zeros(len(sets)) for name in weights}
    for i, notches in enumerate(sets.values()):
        x = points(notches)
        for name, w in weights.items():
            seen[name][i] = reading(x, *w) - base[name]

    print(f"{NAME}: {len(sets)} notch sets, Dw {dw.min():.3f} to {dw.max():.2f} samples")
    show = list(sets) if args.list else [n for n in sets if not n.startswith("random")][:60]
    names = list(sets)
    for name in show:
        i = names.index(name)
        text = " ".join(f"{k} {seen[k][i]:+7.3f} ({seen[k][i] / dw[i]:+5.2f})" for k in weights)
        print(f"  {name:14s} Dw {dw[i]:7.3f}  read: {text}")

    failures = 0
    print("edge shares, one full notch of each width 0 to 7 on its lower edge:")
    for name in weights:
        edges = [seen[name][names.index(f"L{w}")] / dw[names.index(f"L{w}")] for w in range(8)]
        print(f"  {name:12s} " + " ".join(f"{v:+.2f}" for v in edges))
        if max(abs(v - e) for v, e in zip(edges, EXPECTED_EDGE[name])) > TOLERANCE:
            print(f"FAIL {NAME}: {name}: edge shares differ from the ECD section's table")
            failures += 1

    for name in weights:
        ratio = seen[name] / dw
        ns, residual = share(dw, seen[name])
        want_ns, bound = EXPECTED[name]
        issue = names.index("LH3 LH4")
        print(f"{name:12s}: read/Dw {ratio.min():+.3f} to {ratio.max():+.3f}, NS {ns} leaves at most "
              f"{residual:.3f} Dw; widths 3 and 4 on both edges: Dw {dw[issue]:.2f}, read {seen[name][issue]:+.2f}, "
              f"residual {seen[name][issue] - ns / NS_SCALE * dw[issue]:+.2f} samples, "
              f"{seen[name][issue] - dw[issue]:+.2f} with NS 32")
        low, high = EXPECTED_RANGE[name]
        if abs(ratio.min() - low) > TOLERANCE or abs(ratio.max() - high) > TOLERANCE:
            print(f"FAIL {NAME}: {name}: the ECD section has the reading from {low} to {high} Dw")
            failures += 1
        if ns != want_ns or abs(residual - bound) > TOLERANCE:
            print(f"FAIL {NAME}: {name}: the ECD section has NS {want_ns} and {bound} Dw")
            failures += 1
    print(f"PASS {NAME}" if failures == 0 else f"FAIL {NAME}: {failures} checks")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
