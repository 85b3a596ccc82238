#!/usr/bin/env python3
"""Stack correction of the notch delay report: fit, constants and check.

Usage: notch_stack.py [--write]

The carrier phase that the tracking point sees behind a set of notches is computed in floating point
as in notch_band (steady state of an A and a B group through the cascade, the front end and the
64-tap template, 10 carrier phases and 4 sub-sample delays). The report of the bit-accurate model
(notch_model.report) is compared with it on single notches, the stacks of 1 to 8 equal notches on
every guard-band edge, mixed stacks on and near the edges and random legal sets. With --write the
cubic of the report's stack correction is fitted to a set of its own and its constants are written
to rtl/notch/bg_notch_stack_pkg.sv and dv/notch/notch_stack_coef.py. Without it, the committed
constants must equal the fit, and every report must be within the tolerances of the notch bank's
unit section ("Accuracy"). Needs numpy and scipy.
"""

import argparse
import itertools
import math
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "top"))
import notch_band as nbd  # noqa: E402
import notch_bias as nb  # noqa: E402
import notch_model as nm  # noqa: E402

NAME = "notch_stack"
NS_PER_TURN = 10000.0
# Tolerances of the unit section: one notch within 1 ns and the integer report's 0.1 ns, a set of
# notches within the bias target
BIAS_NS = 5.0
SINGLE_NS = 1.1
LOW = nm.GUARD_LOW
HIGH = nm.GUARD_HIGH
DEPTHS = (255, 191, 127, 63)
PAIRS = nm.STACK_PAIRS
TRIPLES = nm.STACK_TRIPLES
# Scale of the constants: t of a pair is the cubic's factor in 2^-COEF_EXP turns per u_a u_b
COEF_EXP = nm.STACK_EXP
T_LIMIT = 2**17
ITERATIONS = 40
# Constants that leave the second-order rule alone, for the figures before the correction
ZERO = ((0,) * len(PAIRS), (0,) * len(TRIPLES))


def kernels():
    cases = []
    for delay in nbd.DELAYS:
        in_phase, quadrature = nbd.period_kernels(delay)
        for i in range(nbd.PHASES):
            phase = 2 * np.pi * i / nbd.PHASES
            cases.append(math.cos(phase) * in_phase - math.sin(phase) * quadrature)
    weights = np.stack(cases, 1)
    size = np.abs(weights).max(1)
    keep = size > size.max() * 1e-9
    return np.fft.fftfreq(nbd.PERIOD)[keep], weights[keep], weights[keep].sum(0)


class Truth:
    def __init__(self):
        self.bins, self.weights, self.reference = kernels()
        self.cache = {}
        self.delay = {}

    def response(self, notch):
        if notch not in self.cache:
            theta, k, depth = notch
            cf = np.array([nm.cos_q15(theta) / 32768.0])
            self.cache[notch] = nbd.response(cf, k, depth, self.bins)[0]
        return self.cache[notch]

    def turns(self, notches):
        """Carrier phase at the tracking point in turns, per case."""
        h = np.ones(len(self.bins), complex)
        for notch in notches:
            h = h * self.response(notch)
        return np.angle((h @ self.weights) / self.reference) / (2 * np.pi)

    def terms(self, notch):
        """Phase, spread and curvature of one notch in 2^-24 turns and its log-magnitude spread in
        2^-20 (model, with the CORDIC)."""
        if notch not in self.delay:
            theta, k, depth = notch
            self.delay[notch] = nm.section_delay(nm.cos_q15(theta), k, depth)
        return self.delay[notch]


def legal_theta(rng, width):
    while True:
        theta = int(rng.integers(256, 32513))
        if theta <= LOW[width] or theta >= HIGH[width]:
            return theta


def edge_notch(rng, width, upper, spread):
    edge = HIGH[width] if upper else LOW[width]
    offset = int(rng.integers(0, spread + 1)) if spread else 0
    return (edge + offset if upper else edge - offset, width + 3)


def make_sets(seed, count, bench=False):
    """(kind, notches) with notches (theta, k, depth); kinds single, stack (equal notches on one edge),
    both (equal notches on both edges of a width), mixed and random. With
    bench, the mixed stacks of the tb_notch segment "stack" come first."""
    rng = np.random.default_rng(seed)
    sets = []
    if bench:
        sets.append(("mixed", [(LOW[w], w + 3, 255) for w in range(8)]))
        sets.append(("mixed", [(HIGH[w], w + 3, 255) for w in range(8)]))
        sets.append(("mixed", [(HIGH[3] if i % 2 else LOW[3], 6, 255) for i in range(8)]))
    for width in range(8):
        for upper in (0, 1):
            for depth in DEPTHS:
                theta, k = edge_notch(rng, width, upper, 0)
                for n in range(1, 9):
                    sets.append(("single" if n == 1 else "stack", [(theta, k, depth)] * n))
    for width in range(8):
        for depth in DEPTHS[:2]:
            for low in range(1, 8):
                for high in range(1, 9 - low):
                    notches = [(LOW[width], width + 3, depth)] * low + [(HIGH[width], width + 3, depth)] * high
                    sets.append(("both", notches))
    for _ in range(count):
        n = int(rng.integers(2, 9))
        one_side = rng.random() < 0.5
        side = int(rng.integers(2))
        notches = []
        for _ in range(n):
            width = int(rng.integers(8))
            upper = side if one_side else int(rng.integers(2))
            spread = int(rng.choice([0, 0, 64, 400, 1500]))
            theta, k = edge_notch(rng, width, upper, spread)
            notches.append((theta, k, int(rng.choice([255, 255, 255, 191, 127, 63, 0]))))
        sets.append(("mixed", notches))
    for _ in range(count):
        n = int(rng.integers(1, 9))
        notches = []
        for _ in range(n):
            width = int(rng.integers(8))
            notches.append((legal_theta(rng, width), width + 3, int(rng.integers(0, 256))))
        sets.append(("single" if n == 1 else "random", notches))
    for _ in range(count // 4):
        width = int(rng.integers(8))
        theta = legal_theta(rng, width)
        sets.append(("single", [(theta, width + 3, int(rng.integers(0, 256)))]))
    return sets


def scaled(terms):
    return nm.stack_inputs(terms)


def monomials(u):
    """Pair products and triple products of u, in the order of the cubic's constants."""
    pairs = [u[a] * u[b] for a, b in PAIRS]
    triples = [u[a] * u[b] * u[c] for a, b, c in TRIPLES]
    return np.array(pairs + triples, dtype=float)


def features(truth, notches):
    terms = [truth.terms(n) for n in notches]
    total = [sum(t[i] for t in terms) for i in range(nm.STACK_VARS)]
    f = monomials(scaled(total))
    for t in terms:
        f = f - monomials(scaled(t))
    return total, f


def reported_turns(notches, coef):
    snap = [[(1, nm.cos_q15(theta), k, depth) for theta, k, depth in notches]]
    rep = nm.report(snap, coef)
    return -rep["phase_delay0"] / 65536 / 10


def wrap(x):
    return (x + 0.5) % 1.0 - 0.5


def fit(truth, sets):
    rows = []
    target = []
    for _, notches in sets:
        total, f = features(truth, notches)
        base = ((8 * total[0] + nm.CURVE_WEIGHT * total[2]) >> 3) / 2**24
        seen = truth.turns(notches)
        # midway between the extreme cases, which the worst case over the cases counts
        offset = wrap(seen - base)
        rows.append(f)
        target.append((offset.max() + offset.min()) / 2)
    a = np.array(rows)
    y = np.array(target)
    scale = np.abs(a).max(0)
    scale[scale == 0] = 1.0
    a = a / scale
    weight = np.ones(len(y))
    for _ in range(ITERATIONS):
        sol, *_ = np.linalg.lstsq(a * weight[:, None], y * weight, rcond=None)
        worst = np.abs(a @ sol - y)
        weight = np.sqrt(weight**2 * (1 + 4 * worst / worst.max()))
        weight /= weight.mean()
    return sol / scale


def quantize(sol):
    """Integer constants: A in 2^-COEF_EXP turns, B in 2^-(COEF_EXP + 16) turns per u."""
    pa = [int(round(v * 2**COEF_EXP)) for v in sol[:len(PAIRS)]]
    pb = [int(round(v * 2**(COEF_EXP + 16))) for v in sol[len(PAIRS):]]
    return pa, pb


def t_bound(coef):
    """Largest |t| of any pair over every legal channel sum (8 times the largest term of one notch)."""
    pa, pb = coef
    top = [abs(v) for v in scaled([8 * v for v in nm.STACK_TERM_MAX])]
    worst = 0
    for i, (a, b) in enumerate(PAIRS):
        acc = abs(pa[i]) * 2**16
        for j, (ta, tb, tc) in enumerate(TRIPLES):
            if (ta, tb) == (a, b):
                acc += abs(pb[j]) * (top[tc] + 1)
        worst = max(worst, (acc >> 16) + 1)
    return worst


def check(truth, sets, coef):
    rows = {}
    worst_n = {}
    failures = 0
    for kind, notches in sets:
        seen = truth.turns(notches)
        new = reported_turns(notches, coef)
        old = reported_turns(notches, ZERO)
        err_new = float(np.abs(wrap(new - seen)).max() * NS_PER_TURN)
        err_old = float(np.abs(wrap(old - seen)).max() * NS_PER_TURN)
        r = rows.setdefault(kind, [0, 0.0, 0.0])
        r[0] += 1
        r[1] = max(r[1], err_old)
        r[2] = max(r[2], err_new)
        n = len(notches)
        worst_n[n] = max(worst_n.get(n, 0.0), err_new)
        limit = SINGLE_NS if n == 1 else BIAS_NS
        if err_new > limit:
            failures += 1
            if failures <= 10:
                print(f"FAIL {NAME}: {kind} set {notches}: {err_new:.2f} ns, limit {limit:.1f} ns")
    return rows, worst_n, failures


def write(coef):
    pa, pb = coef
    gen = "dv/notch/notch_stack.py --write"
    sv = [f"// Generated by {gen}; do not edit.", "// Constants of the notch report's stack correction",
          "package bg_notch_stack_pkg;", "",
          f"  localparam int unsigned PAIRS = {len(pa)};", f"  localparam int unsigned TRIPLES = {len(pb)};", "",
          "  localparam logic signed [31:0] PAIR_COEF[PAIRS] = '{"]
    sv.append(",\n".join(f"      32'sd{v}" if v >= 0 else f"      -32'sd{-v}" for v in pa))
    sv.append("  };")
    sv.append("")
    sv.append("  localparam logic signed [31:0] TRIPLE_COEF[TRIPLES] = '{")
    sv.append(",\n".join(f"      32'sd{v}" if v >= 0 else f"      -32'sd{-v}" for v in pb))
    sv.append("  };")
    sv.append("")
    sv.append("  // log2(1 + j / 256) in 2^-20 for j = 0 .. 256")
    sv.append(f"  localparam int unsigned LOG_ENTRIES = {len(nm.LOG_TABLE)};")
    sv.append("")
    sv.append("  localparam logic [20:0] LOG_TABLE[LOG_ENTRIES] = '{")
    sv.append(",\n".join(f"      21'd{v}" for v in nm.LOG_TABLE))
    sv.append("  };")
    sv.append("")
    sv.append("endpackage")
    (HERE.parents[1] / "rtl" / "notch" / "bg_notch_stack_pkg.sv").write_text("\n".join(sv) + "\n")
    py = [f'"""Generated by {gen}; do not edit. Constants of the report\'s stack correction."""', "",
          f"PAIR_COEF = {tuple(pa)}", f"TRIPLE_COEF = {tuple(pb)}"]
    (HERE / "notch_stack_coef.py").write_text("\n".join(py) + "\n")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--write", action="store_true", help="fit and write the constants")
    args = ap.parse_args()
    truth = Truth()
    coef = quantize(fit(truth, make_sets(11, 700)))
    bound = t_bound(coef)
    print(f"{NAME}: constants A {coef[0]}, B {coef[1]}, largest |t| {bound}")
    if bound >= T_LIMIT:
        print(f"FAIL {NAME}: t reaches {bound}, beyond 18 bits")
        return 1
    if args.write:
        write(coef)
        print(f"{NAME}: wrote the constants")
    committed = (tuple(nm.STACK_PAIR_COEF), tuple(nm.STACK_TRIPLE_COEF))
    failures = 0
    if committed != (tuple(coef[0]), tuple(coef[1])):
        print(f"FAIL {NAME}: the committed constants differ from the fit")
        failures += 1
    scene = [(LOW[3], 6, 255)] * 8
    seen = truth.turns(scene)
    scene_new = float(np.abs(wrap(reported_turns(scene, committed) - seen)).max() * NS_PER_TURN)
    scene_old = float(np.abs(wrap(reported_turns(scene, ZERO) - seen)).max() * NS_PER_TURN)
    print(f"{NAME}: eight notches of width 3 at LOW[3], depth 255: {scene_old:.2f} ns before the "
          f"correction, {scene_new:.2f} ns with it")
    if scene_new > BIAS_NS:
        print(f"FAIL {NAME}: the stacked set is {scene_new:.2f} ns off")
        failures += 1
    rows, worst_n, bad = check(truth, make_sets(23, 500, bench=True), committed)
    failures += bad
    print(" sets      count  before (ns)  with the correction (ns)")
    for kind in ("single", "stack", "both", "mixed", "random"):
        count, old, new = rows[kind]
        print(f" {kind:8s} {count:6d}  {old:10.2f}  {new:10.2f}")
    print(" worst by notch count: " + ", ".join(f"{n} {worst_n[n]:.2f}" for n in sorted(worst_n)))
    print(f"PASS {NAME}" if failures == 0 else f"FAIL {NAME}: {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
