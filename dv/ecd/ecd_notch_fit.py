#!/usr/bin/env python3
"""Notch share NS of the ECD fit for each notch set (ECD section, "Notch correction").

The check fails unless NS / 32 of Dw is within Dw / 64 + 2^-15 samples of what the fit reads, for
every notch set and both fits, and unless the section's tables match. Needs numpy only.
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

# Pulse train of the top-level tests, with the master codes
GRI = 4240
SPACING = 320
PULSES = 8
CODES = (0x00AC, 0x0006)
FIRST = 1000

NS_SCALE = 32
NS_MIN = -64
NS_MAX = 63

WEIGHTS = {
    "recommended": (3, 12, (45.0,), 1e-4),
    "plain 3-12": (3, 12, (), None),
}

# ECD section, "Notch correction": the share of one full notch on its guard-band edge per width,
# the range of the per-set NS, and for information the range of the reading over Dw with the fixed NS nearest its middle and
# the largest residual that NS leaves, as a share of Dw
EXPECTED_EDGE = {
    "recommended": (0.87, 0.84, 0.68, 0.32, -0.03, -0.28, -0.46, -0.63),
    "plain 3-12": (1.00, 1.03, 1.08, 1.14, 1.16, 1.04, 0.99, 0.91),
}
EXPECTED_NS = {"recommended": (-21, 35), "plain 3-12": (29, 40)}
# for information, the largest change of the reading for a slot one cycle early or late, and the
# sets where it exceeds SLIP_MARGIN or the fit gives no reading
EXPECTED_OFF = {"recommended": (7.93, ["LH2 x4", "LH3 x4"]), "plain 3-12": (3.19, ["LH3 x4"])}
OFF_TOLERANCE = 0.02
CYCLE = 10
# half a cycle less the recommended hysteresis: a slot one cycle off that reads the notches this
# much differently may not slip
SLIP_MARGIN = 4.25
EXPECTED_FIXED = {"recommended": (-0.66, 1.09, 7, 0.88), "plain 3-12": (0.89, 1.26, 34, 0.19)}
TOLERANCE = 0.006

# Residual bound of the per-set NS: half a step of 1/32 of Dw, plus 2^-15 samples for the report
# rounded to 2^-16 and the floor of the correction
BOUND_SHARE = 1.0 / (2 * NS_SCALE)
BOUND_ROUND = 2.0**-15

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

    def __init__(self, model, gri=GRI, pulses=PULSES, spacing=SPACING):
        self.model = model
        period = 2 * gri
        n = np.arange(period)
        self.starts = []
        train = np.zeros(period)
        for group in range(2):
            for pulse in range(pulses):
                start = FIRST + group * gri + pulse * spacing
                sign = -1.0 if (CODES[group] >> pulse) & 1 else 1.0
                train += sign * ef.envelope((n - start) % period)
                self.starts.append((start, sign))
        fe = np.zeros(period)
        fe[:len(ef.FE)] = ef.FE
        self.period = period
        self.base = np.fft.fft(train) * np.fft.fft(np.roll(fe, -ef.FE_HALF))
        self.freq = 0.1 + np.fft.fftfreq(period)
        self.taps = 4 * np.arange(len(model.h))

    def __call__(self, notches, offset=0):
        """Points of a slot whose tracking point lies offset samples after the pulse's."""
        sig = np.fft.ifft(self.base * response(notches, self.freq))
        x = np.zeros(ef.POINTS, complex)
        for start, sign in self.starts:
            for j in range(ef.POINTS):
                where = start + offset + self.taps + 4 * (j - 8)
                x[j] += sign * np.dot(self.model.h, sig[where % self.period])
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


def per_set(dw0, seen, dw1=None, nw=8):
    """NS of each set, the residual it leaves in samples after the unit's correction (each loop
    reports its group delay in 2^-16 samples), and whether the field clamped it."""
    dw1 = dw0 if dw1 is None else dw1
    dw = (nw * dw0 + (16 - nw) * dw1) / 16
    wanted = np.floor(NS_SCALE * seen / dw + 0.5)
    ns = np.clip(wanted, NS_MIN, NS_MAX).astype(int)
    report0 = np.floor(dw0 * 2.0**16 + 0.5)
    report1 = np.floor(dw1 * 2.0**16 + 0.5)
    correction = np.floor(ns * (nw * report0 + (16 - nw) * report1) / 512) / 2.0**16
    return ns, seen - correction, wanted != ns


def fixed(dw, seen):
    """Fixed NS nearest the middle of the range of the reading over Dw, and the largest residual
    it leaves as a share of Dw."""
    ratio = seen / dw
    ns = int(np.clip(np.floor(NS_SCALE * (ratio.min() + ratio.max()) / 2 + 0.5), NS_MIN, NS_MAX))
    return ratio.min(), ratio.max(), ns, float(np.abs(ratio - ns / NS_SCALE).max())


def parse_notch(text):
    f0, width, depth = (int(v, 0) for v in text.split(","))
    if not (F_MIN <= f0 <= F_MAX and 0 <= width <= 7 and 0 <= depth <= 255):
        raise argparse.ArgumentTypeError(f"notch {text}: f0 {F_MIN} to {F_MAX}, width 0 to 7, depth 0 to 255")
    if LOW[width] < f0 < HIGH[width]:
        raise argparse.ArgumentTypeError(f"notch {text}: f0 inside the guard band of width {width}")
    return (f0, width, depth)


def loop_points(points, notches):
    """Points of one loop with the notches' phase at the carrier removed, as the tracking does."""
    return points(notches) * np.exp(-1j * np.angle(response(notches, 0.1)))


def one_set(args, model, sets, label):
    """NS of one notch set per loop for one weight set, loop weight and train."""
    points = Points(model, args.gri, args.pulses, args.spacing)
    w = model.weights(*WEIGHTS[args.weights])[:2]
    nw = min(args.nw, 16)
    dw0, dw1 = (group_delay(notches) for notches in sets)
    x = (nw * loop_points(points, sets[0]) + (16 - nw) * loop_points(points, sets[1])) / 16
    seen = reading(x, *w) - reading(points([]), *w)
    dw = (nw * dw0 + (16 - nw) * dw1) / 16
    ns, residual, clamped = per_set(np.array([dw0]), np.array([seen]), np.array([dw1]), nw)
    print(f"{label}, {args.weights} weights, NW {nw}, GRI {args.gri}, {args.pulses} pulses at {args.spacing}: "
          f"Dw {dw:.3f} samples, read {seen:+.3f} samples, share {seen / dw:+.4f}, NS {ns[0]}, "
          f"residual {residual[0]:+.3f} samples{' (clamped)' if clamped[0] else ''}")
    return 1 if clamped[0] else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=200, help="number of random notch sets")
    parser.add_argument("--list", action="store_true", help="print every set")
    parser.add_argument("--set", help="print the NS of this named notch set only (see --list)")
    parser.add_argument("--notch", type=parse_notch, action="append", metavar="F0,WIDTH,DEPTH",
                        help="print the NS of the set of these notches only (repeat for each notch)")
    parser.add_argument("--notch1", type=parse_notch, action="append", metavar="F0,WIDTH,DEPTH",
                        help="loop 1's notches where they differ from --notch (loop 0)")
    parser.add_argument("--nw", type=int, default=8, help="loop weight NW of the ECD word")
    parser.add_argument("--weights", choices=list(WEIGHTS), default="recommended")
    parser.add_argument("--gri", type=int, default=GRI, help="GRI in samples")
    parser.add_argument("--pulses", type=int, default=PULSES, help="pulses per group")
    parser.add_argument("--spacing", type=int, default=SPACING, help="pulse spacing in samples")
    args = parser.parse_args()

    model = ef.Model()
    sets = notch_sets(args.seed, args.random)
    if args.notch or args.notch1:
        loops = (args.notch or [], args.notch1 or args.notch or [])
        text = " and ".join(" ".join(f"{f0}/{width}/{depth}" for f0, width, depth in notches) or "none"
                            for notches in loops)
        return one_set(args, model, loops, f"notches {text}")
    if args.set:
        if args.set not in sets:
            print(f"{NAME}: no notch set {args.set!r}")
            return 2
        return one_set(args, model, (sets[args.set], sets[args.set]), args.set)

    points = Points(model, args.gri, args.pulses, args.spacing)
    weights = {name: model.weights(*cfg)[:2] for name, cfg in WEIGHTS.items()}
    clean = points([])
    base = {name: reading(clean, *w) for name, w in weights.items()}
    names = list(sets)
    dw = np.array([group_delay(s) for s in sets.values()])
    seen = {name: np.zeros(len(sets)) for name in weights}
    off = {name: np.zeros(len(sets)) for name in weights}
    clean_off = [points([], offset) for offset in (-CYCLE, CYCLE)]
    for i, notches in enumerate(sets.values()):
        x = points(notches)
        x_off = [points(notches, offset) for offset in (-CYCLE, CYCLE)]
        for name, w in weights.items():
            seen[name][i] = reading(x, *w) - base[name]
            off[name][i] = max(abs(reading(a, *w) - reading(b, *w) - seen[name][i])
                               for a, b in zip(x_off, clean_off))
    result = {name: per_set(dw, seen[name]) for name in weights}

    print(f"{NAME}: {len(sets)} notch sets, Dw {dw.min():.4f} to {dw.max():.2f} samples")
    show = names if args.list else [n for n in names if not n.startswith("random")][:60]
    for name in show:
        i = names.index(name)
        text = " ".join(f"{k} {seen[k][i]:+7.3f} NS {result[k][0][i]:+3d} ({result[k][1][i]:+.3f})"
                        for k in weights)
        print(f"  {name:14s} Dw {dw[i]:7.3f}  read: {text}")

    failures = 0
    bound = BOUND_SHARE * dw + BOUND_ROUND
    for name in weights:
        ns, residual, clamped = result[name]
        over = np.abs(residual) > bound
        print(f"{name:12s}: NS per set {ns.min()} to {ns.max()}, {clamped.sum()} sets outside the field, "
              f"residual at most {np.abs(residual).max():.3f} samples and {np.abs(residual / bound).max():.2f} "
              f"of the bound Dw / 64 + 2^-15")
        if (ns.min(), ns.max()) != EXPECTED_NS[name]:
            print(f"FAIL {NAME}: {name}: the ECD section has NS {EXPECTED_NS[name][0]} to {EXPECTED_NS[name][1]}")
            failures += 1
        for i in np.flatnonzero(over | clamped):
            print(f"FAIL {NAME}: {name}: {names[i]}: Dw {dw[i]:.3f}, read {seen[name][i]:+.3f}, "
                  f"NS {ns[i]}{' clamped' if clamped[i] else ''}, residual {residual[i]:+.3f} samples")
            failures += 1

    print("edge shares, one full notch of each width 0 to 7 on its lower edge:")
    for name in weights:
        edges = [seen[name][names.index(f"L{w}")] / dw[names.index(f"L{w}")] for w in range(8)]
        print(f"  {name:12s} " + " ".join(f"{v:+.2f}" for v in edges))
        if max(abs(v - e) for v, e in zip(edges, EXPECTED_EDGE[name])) > TOLERANCE:
            print(f"FAIL {NAME}: {name}: edge shares differ from the ECD section's table")
            failures += 1

    print("for information, one fixed NS over every set:")
    for name in weights:
        low, high, ns, residual = fixed(dw, seen[name])
        print(f"  {name:12s} read/Dw {low:+.3f} to {high:+.3f}, NS {ns} leaves at most {residual:.3f} Dw")
        want = EXPECTED_FIXED[name]
        if (abs(low - want[0]) > TOLERANCE or abs(high - want[1]) > TOLERANCE or ns != want[2]
                or abs(residual - want[3]) > TOLERANCE):
            print(f"FAIL {NAME}: {name}: the ECD section has {want[0]} to {want[1]} Dw, NS {want[2]}, "
                  f"{want[3]} Dw")
            failures += 1
    print("for information, a slot one cycle early or late reads the notches differently by at most:")
    for name in weights:
        finite = np.where(np.isnan(off[name]), -1.0, off[name])
        worst = int(np.argmax(finite))
        stuck = [n for n, v in zip(names, off[name]) if not v <= SLIP_MARGIN]
        print(f"  {name:12s} {finite[worst]:.2f} samples ({names[worst]}, Dw {dw[worst]:.2f}), "
              f"{finite[dw < 10].max():.2f} with Dw under 10 samples; above {SLIP_MARGIN} or no reading: "
              f"{', '.join(stuck) or 'none'}")
        want_off, want_stuck = EXPECTED_OFF[name]
        if not abs(finite[worst] - want_off) <= OFF_TOLERANCE or stuck != want_stuck:
            print(f"FAIL {NAME}: {name}: the ECD section has {want_off} samples one cycle off, and "
                  f"{', '.join(want_stuck) or 'no set'} above {SLIP_MARGIN} or without a reading")
            failures += 1
    print(f"PASS {NAME}" if failures == 0 else f"FAIL {NAME}: {failures} checks")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
