#!/usr/bin/env python3
"""Stack correction of the notch delay report: fit, constants and check.

Usage: notch_stack.py [--write] [--relative]

The carrier phase that the tracking point sees behind a set of notches is computed in floating point
as in notch_band (steady state of an A and a B group through the cascade, the front end and the
64-tap template, 10 carrier phases and 4 sub-sample delays). The report of the bit-accurate model
(notch_model.report, with the gate of the stack correction) is compared with it. The cubic is
fitted on sets of its own (fit classes) and checked on sets that the fit never sees: held-out sets
from other seeds, offsets and depths, and a scan of stacks, clusters and mixed sets across the whole
legal range. Every checked set must be within the bias target plus 1 ns per notch (a single notch
within 1.1 ns). With --relative a checked set also fails when it is more than 1 ns worse than the
second-order rule alone. With --write the constants and the gate are written to
rtl/notch/bg_notch_stack_pkg.sv and dv/notch/notch_stack_coef.py. Without it, the committed
constants must equal the fit, the per-notch maxima the scan of them, and the unit section's tables
the package. Needs numpy and scipy.
"""

import argparse
import math
import re
import sys
from pathlib import Path

import numpy as np
from scipy.optimize import linprog

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "top"))
import notch_band as nbd  # noqa: E402
import notch_model as nm  # noqa: E402

NAME = "notch_stack"
NS_PER_TURN = 10000.0
# Tolerances of the unit section: one notch within 1 ns and the integer report's 0.1 ns, a set of
# notches within the bias target plus 1 ns per notch, and no set more than 1 ns worse than the
# second-order rule alone
BIAS_NS = 5.0
PER_NOTCH_NS = 1.0
SINGLE_NS = 1.1
WORSE_NS = 1.0
LOW = nm.GUARD_LOW
HIGH = nm.GUARD_HIGH
SPAN = nm.GATE_SPAN
WIDTHS = 8
PAIRS = nm.STACK_PAIRS
TRIPLES = nm.STACK_TRIPLES
COEF_EXP = nm.STACK_EXP
# Operand widths of bg_notch_cubic: B is 18 bits signed, A 2^16 fits 36 bits, and t 18 bits
B_LIMIT = 2**17
A_LIMIT = 2**19
T_LIMIT = 2**17
# Accumulator of one cubic (bg_notch_cubic OUT_W)
SUM_BITS = 52
ZERO = ((0,) * len(PAIRS), (0,) * len(TRIPLES))
FIT_DEPTHS = (255, 191, 127, 63)
HELD_DEPTHS = (223, 159, 95, 31)
THETA_MIN = 256
THETA_MAX = 32512
DOC = ROOT / "doc" / "units" / "notch.rst"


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


def gated(notch):
    theta, k, _ = notch
    lo, hi = nm.gate_bounds(k - 3)
    return lo <= nm.cos_q15(theta) <= hi


def near(width, upper, offset):
    return HIGH[width] + offset if upper else LOW[width] - offset


def legal(theta, width):
    return THETA_MIN <= theta <= THETA_MAX and (theta <= LOW[width] or theta >= HIGH[width])


def legal_theta(rng, width):
    while True:
        theta = int(rng.integers(THETA_MIN, THETA_MAX + 1))
        if legal(theta, width):
            return theta


def held(theta, width):
    """A frequency held out of the guard band of the width, as the bank holds it."""
    theta = min(max(theta, THETA_MIN), THETA_MAX)
    if LOW[width] < theta < HIGH[width]:
        return LOW[width] if theta < nm.BAND_SPLIT >> 16 else HIGH[width]
    return theta


def fit_offsets(span):
    """Distances from the edge of the fit's stacks, off the scan's grid of 50."""
    near_edge = [o for o in (0, 37, 112, 187, 262, 337, 412, 487, 562, 637) if o <= span]
    return sorted(set(near_edge + list(range(712, span + 1, 300)) + [span]))


def far_edge(rng, count, span_of, depths):
    """Wide notches anywhere with a stack near one edge."""
    sets = []
    for _ in range(count):
        far = int(rng.integers(1, 4))
        stack = int(rng.integers(1, 9 - far))
        notches = []
        for _ in range(far):
            width = int(rng.integers(3))
            notches.append((legal_theta(rng, width), width + 3, 255))
        width = int(rng.integers(WIDTHS))
        upper = int(rng.integers(2))
        offset = int(rng.integers(0, span_of(width) + 1))
        notches += [(near(width, upper, offset), width + 3, int(rng.choice(depths)))] * stack
        sets.append(notches)
    return sets


def fit_sets():
    """Fit classes: stacks near every edge, both edges of a width, mixed sets near the edges, wide
    notches far out with a stack near an edge, and stacks beyond the gate."""
    classes = {"fit stack": [], "fit both": [], "fit mixed": [], "fit far": []}
    for width in range(WIDTHS):
        for upper in (0, 1):
            for depth in FIT_DEPTHS:
                for offset in fit_offsets(SPAN[width]):
                    theta = near(width, upper, offset)
                    if THETA_MIN <= theta <= THETA_MAX:
                        for n in range(2, 9):
                            classes["fit stack"].append([(theta, width + 3, depth)] * n)
        for depth in FIT_DEPTHS[:2]:
            for low in range(1, 8):
                for high in range(1, 9 - low):
                    classes["fit both"].append([(LOW[width], width + 3, depth)] * low +
                                               [(HIGH[width], width + 3, depth)] * high)
    rng = np.random.default_rng(11)
    for _ in range(700):
        n = int(rng.integers(2, 9))
        one_side = rng.random() < 0.5
        side = int(rng.integers(2))
        notches = []
        for _ in range(n):
            width = int(rng.integers(WIDTHS))
            upper = side if one_side else int(rng.integers(2))
            offset = int(rng.integers(0, SPAN[width] + 1)) if rng.random() < 0.7 else 0
            notches.append((near(width, upper, offset), width + 3,
                            int(rng.choice([255, 255, 255, 191, 127, 63, 0]))))
        classes["fit mixed"].append(notches)
    classes["fit far"] = far_edge(np.random.default_rng(13), 400, lambda w: SPAN[w], (255, 191))
    for width in range(WIDTHS):
        for upper in (0, 1):
            for offset in (SPAN[width] + 100, SPAN[width] + 400, 2 * SPAN[width]):
                theta = near(width, upper, offset)
                if THETA_MIN <= theta <= THETA_MAX:
                    for n in (4, 8):
                        classes["fit far"].append([(theta, width + 3, 255)] * n)
    return classes


def far_sets():
    """Legal stacks away from the guard band edges, outside the gate."""
    return [[(LOW[0] - 3000, 3, 255)] * 8, [(LOW[0] - 1000, 3, 255)] * 8, [(LOW[0] - 3000, 3, 255)] * 4,
            [(LOW[1] - 1800, 4, 255)] * 8, [(LOW[3] - 300, 6, 255)] * 8, [(LOW[4] - 100, 7, 255)] * 8,
            [(LOW[5] - 100, 8, 255)] * 8]


def check_sets():
    """Checked classes, none of whose sets is a fit set."""
    classes = {}
    singles = []
    for width in range(WIDTHS):
        for upper in (0, 1):
            for depth in FIT_DEPTHS + HELD_DEPTHS:
                singles.append([(HIGH[width] if upper else LOW[width], width + 3, depth)])
    rng = np.random.default_rng(23)
    for _ in range(200):
        width = int(rng.integers(WIDTHS))
        singles.append([(legal_theta(rng, width), width + 3, int(rng.integers(0, 256)))])
    classes["single"] = singles
    scene = [(LOW[3], 6, 255)] * 8
    bench = [[(LOW[w], w + 3, 255) for w in range(WIDTHS)], [(HIGH[w], w + 3, 255) for w in range(WIDTHS)],
             [(HIGH[3] if i % 2 else LOW[3], 6, 255) for i in range(8)]]
    classes["named"] = [scene] + bench + far_sets()
    rng = np.random.default_rng(29)
    held_stack = []
    for _ in range(400):
        n = int(rng.integers(2, 9))
        width = int(rng.integers(WIDTHS))
        upper = int(rng.integers(2))
        offset = int(rng.integers(0, SPAN[width] + 1))
        held_stack.append([(near(width, upper, offset), width + 3, int(rng.choice(HELD_DEPTHS)))] * n)
    classes["held stack"] = held_stack
    held_mixed = []
    for _ in range(400):
        n = int(rng.integers(2, 9))
        notches = []
        for _ in range(n):
            width = int(rng.integers(WIDTHS))
            upper = int(rng.integers(2))
            notches.append((near(width, upper, int(rng.integers(0, SPAN[width] + 1))), width + 3,
                            int(rng.integers(0, 256))))
        held_mixed.append(notches)
    classes["held mixed"] = held_mixed
    classes["held far"] = far_edge(rng, 400, lambda w: 2 * SPAN[w], (255, 223, 159))
    scan = []
    offsets = list(range(0, 400, 50)) + list(range(400, 3001, 200)) + [4000, 6000, 10000, 20000]
    for width in range(WIDTHS):
        for upper in (0, 1):
            for offset in offsets:
                theta = near(width, upper, offset)
                if THETA_MIN <= theta <= THETA_MAX:
                    for n in (2, 4, 6, 8):
                        for depth in (255, 127):
                            scan.append([(theta, width + 3, depth)] * n)
    classes["scan stack"] = scan
    rng = np.random.default_rng(31)
    for name, widths in (("scan wide cluster", 3), ("scan cluster", WIDTHS)):
        sets = []
        for _ in range(400):
            centre = legal_theta(rng, int(rng.integers(widths)))
            notches = []
            for _ in range(int(rng.integers(2, 9))):
                width = int(rng.integers(widths))
                notches.append((held(centre + int(rng.integers(-200, 201)), width), width + 3,
                                int(rng.choice([255, 191, 127]))))
            sets.append(notches)
        classes[name] = sets
    random_sets = []
    for _ in range(400):
        notches = []
        for _ in range(int(rng.integers(2, 9))):
            width = int(rng.integers(WIDTHS))
            notches.append((legal_theta(rng, width), width + 3, int(rng.integers(0, 256))))
        random_sets.append(notches)
    classes["scan random"] = random_sets
    return classes


def key(notches):
    return tuple(sorted(notches))


def gated_terms(truth, notches):
    return [truth.terms(n) for n in notches if gated(n)]


def monomials(u):
    pairs = [u[a] * u[b] for a, b in PAIRS]
    triples = [u[a] * u[b] * u[c] for a, b, c in TRIPLES]
    return np.array(pairs + triples, dtype=float)


def features(truth, notches):
    terms = gated_terms(truth, notches)
    total = [sum(t[i] for t in terms) for i in range(nm.STACK_VARS)]
    f = monomials(nm.stack_inputs(total))
    for t in terms:
        f = f - monomials(nm.stack_inputs(t))
    return f


def wrap(x):
    return (x + 0.5) % 1.0 - 0.5


def reported_turns(notches, coef):
    snap = [[(1, nm.cos_q15(theta), k, depth) for theta, k, depth in notches]]
    return -nm.report(snap, coef)["phase_delay0"] / 65536 / 10


def bound_ns(notches):
    return SINGLE_NS if len(notches) == 1 else BIAS_NS + PER_NOTCH_NS * len(notches)


def fit(truth, sets):
    """Constants that minimise the worst excess of a fit set over its limit: the second-order rule's
    error plus WORSE_NS, or the bias target, whichever is smaller. The carrier
    phases and sub-sample delays spread every set's error, and the part that no report can take
    counts against the limit."""
    rows, mid, tol = [], [], []
    for notches in sets:
        terms = [truth.terms(n) for n in notches]
        phase = sum(t[0] for t in terms)
        curve = sum(t[2] for t in terms)
        base = ((8 * phase + nm.CURVE_WEIGHT * curve) >> 3) / 2**24
        offset = wrap(truth.turns(notches) - base)
        centre = (offset.max() + offset.min()) / 2
        half = (offset.max() - offset.min()) / 2
        limit = min(abs(centre) + half + WORSE_NS / NS_PER_TURN,
                    BIAS_NS / NS_PER_TURN)
        rows.append(features(truth, notches))
        mid.append(centre)
        tol.append(limit - half)
    a = np.array(rows)
    y = np.array(mid)
    tol = np.array(tol)
    scale = np.abs(a).max(0)
    scale[scale == 0] = 1.0
    a = a / scale
    keep = np.abs(a).sum(1) > 0
    a, y, tol = a[keep], y[keep], tol[keep]
    m, n = a.shape
    cost = np.zeros(n + 1)
    cost[-1] = 1.0
    upper = np.vstack([np.hstack([a, -np.ones((m, 1))]), np.hstack([-a, -np.ones((m, 1))])])
    result = linprog(cost, A_ub=upper, b_ub=np.concatenate([y + tol, tol - y]),
                     bounds=[(None, None)] * (n + 1), method="highs")
    if result.status != 0:
        raise RuntimeError(f"{NAME}: the fit did not solve: {result.message}")
    sol = result.x[:n] / scale
    pa = [int(round(v * 2**COEF_EXP)) for v in sol[:len(PAIRS)]]
    pb = [int(round(v * 2**(COEF_EXP + 16))) for v in sol[len(PAIRS):]]
    return (pa, pb), result.x[-1] * NS_PER_TURN


def term_maxima():
    """Largest |phase|, |spread|, |curve| and |slope| of one legal notch: every width and depth on
    both edges, and a frequency grid at five depths."""
    top = [0] * nm.STACK_VARS
    notches = set()
    for width in range(WIDTHS):
        for depth in range(256):
            notches.add((LOW[width], width + 3, depth))
            notches.add((HIGH[width], width + 3, depth))
        for theta in range(THETA_MIN, THETA_MAX + 1, 256):
            if legal(theta, width):
                for depth in (0, 63, 127, 191, 255):
                    notches.add((theta, width + 3, depth))
    for theta, k, depth in notches:
        terms = nm.section_delay(nm.cos_q15(theta), k, depth)
        top = [max(t, abs(v)) for t, v in zip(top, terms)]
    return tuple(top)


def t_bound(coef, maxima):
    """Largest |t| of any pair over every channel sum of up to eight notches within the maxima."""
    pa, pb = coef
    top = [abs(v) + 1 for v in nm.stack_inputs([8 * v for v in maxima])]
    worst = 0
    for i, (a, b) in enumerate(PAIRS):
        acc = abs(pa[i]) * 2**16
        for j, (ta, tb, tc) in enumerate(TRIPLES):
            if (ta, tb) == (a, b):
                acc += abs(pb[j]) * top[tc]
        worst = max(worst, (acc >> 16) + 1)
    return worst, top


def sum_bound(coef, maxima):
    """Largest |F| of one cubic, in bits."""
    t_max, top = t_bound(coef, maxima)
    total = sum(top[a] * top[b] for a, b in PAIRS) * t_max
    return math.log2(total)


def write(coef):
    pa, pb = coef
    gen = "dv/notch/notch_stack.py --write"
    sv = [f"// Generated by {gen}; do not edit.", "// Constants of the notch report's stack correction",
          "package bg_notch_stack_pkg;", "",
          f"  localparam int unsigned PAIRS = {len(pa)};", f"  localparam int unsigned TRIPLES = {len(pb)};",
          f"  localparam int unsigned GATE_WIDTHS = {WIDTHS};", "",
          "  localparam logic signed [31:0] PAIR_COEF[PAIRS] = '{"]
    sv.append(",\n".join(f"      32'sd{v}" if v >= 0 else f"      -32'sd{-v}" for v in pa))
    sv.append("  };")
    sv.append("")
    sv.append("  localparam logic signed [31:0] TRIPLE_COEF[TRIPLES] = '{")
    sv.append(",\n".join(f"      32'sd{v}" if v >= 0 else f"      -32'sd{-v}" for v in pb))
    sv.append("  };")
    sv.append("")
    sv.append("  // Cosine range of a gated notch per width: CH[w] (GATE_C_MIN) to CL[w] (GATE_C_MAX)")
    bounds = [nm.gate_bounds(w) for w in range(WIDTHS)]
    for name, idx in (("GATE_C_MIN", 0), ("GATE_C_MAX", 1)):
        sv.append(f"  localparam logic signed [15:0] {name}[GATE_WIDTHS] = '{{")
        sv.append(",\n".join(f"      16'sd{b[idx]}" for b in bounds))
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
    (ROOT / "rtl" / "notch" / "bg_notch_stack_pkg.sv").write_text("\n".join(sv) + "\n")
    py = [f'"""Generated by {gen}; do not edit. Constants of the report\'s stack correction."""', "",
          f"PAIR_COEF = {tuple(pa)}", f"TRIPLE_COEF = {tuple(pb)}"]
    (HERE / "notch_stack_coef.py").write_text("\n".join(py) + "\n")


def number(text):
    return int(text.replace(",", ""))


def doc_tables():
    """The constants and the gate table of the unit section ("Delay report")."""
    text = DOC.read_text()
    pairs = {}
    triples = {}
    for m in re.finditer(r"   \* - \((\d), (\d)\)\n     - (-?[\d,]+)\n     - (.*)\n", text):
        pairs[(int(m.group(1)), int(m.group(2)))] = number(m.group(3))
        for part in m.group(4).split(";"):
            t = re.fullmatch(r"\s*\((\d), (\d), (\d)\) (-?[\d,]+)\s*", part)
            if not t:
                raise ValueError(f"{NAME}: unparsed constant {part!r} in the unit section")
            triples[tuple(int(t.group(i)) for i in (1, 2, 3))] = number(t.group(4))
    gate = {}
    pattern = (r"   \* - (\d)\n     - ([\d,]+)\n     - ([\d,]+) to ([\d,]+), ([\d,]+) to ([\d,]+)\n"
               r"     - (-?[\d,]+)\n     - (-?[\d,]+)\n")
    for m in re.finditer(pattern, text):
        gate[int(m.group(1))] = tuple(number(m.group(i)) for i in range(2, 9))
    return pairs, triples, gate


def check_doc(coef):
    pairs, triples, gate = doc_tables()
    errors = []
    if [pairs.get(p) for p in PAIRS] != list(coef[0]):
        errors.append("the pair constants of the unit section differ from the package")
    if [triples.get(t) for t in TRIPLES] != list(coef[1]):
        errors.append("the triple constants of the unit section differ from the package")
    for w in range(WIDTHS):
        lo, hi = nm.gate_bounds(w)
        want = (SPAN[w], LOW[w] - SPAN[w], LOW[w], HIGH[w], HIGH[w] + SPAN[w], hi, lo)
        if gate.get(w) != want:
            errors.append(f"the gate row of width {w} in the unit section is {gate.get(w)}, expected {want}")
    return errors


def evaluate(truth, classes, coef):
    """Per class: count, worst with the correction, worst without, worst excess over the second-order
    rule, sets over their bound, sets more than WORSE_NS worse, and the failing sets."""
    table = {}
    by_count = {}
    for name, sets in classes.items():
        row = [0, 0.0, 0.0, -math.inf, [], []]
        for notches in sets:
            seen = truth.turns(notches)
            new = float(np.abs(wrap(reported_turns(notches, coef) - seen)).max() * NS_PER_TURN)
            old = float(np.abs(wrap(reported_turns(notches, ZERO) - seen)).max() * NS_PER_TURN)
            row[0] += 1
            row[1] = max(row[1], new)
            row[2] = max(row[2], old)
            row[3] = max(row[3], new - old)
            if new > bound_ns(notches):
                row[4].append((notches, new, old))
            if new > old + WORSE_NS:
                row[5].append((notches, new, old))
            by_count[len(notches)] = max(by_count.get(len(notches), 0.0), new)
        table[name] = row
    return table, by_count


def show(notches):
    runs = []
    for notch in notches:
        if runs and runs[-1][0] == notch:
            runs[-1][1] += 1
        else:
            runs.append([notch, 1])
    return ", ".join(f"{n} x (f {t}, w {k - 3}, d {d})" for (t, k, d), n in runs)


def print_table(title, table):
    print(f" {title:18s} count  worst (ns)  without X (ns)  worst excess (ns)  over bound  worse by 1 ns")
    for name, (count, new, old, excess, over, worse) in table.items():
        print(f" {name:18s} {count:5d}  {new:10.2f}  {old:14.2f}  {excess:17.2f}  {len(over):10d}  {len(worse):13d}")


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--write", action="store_true", help="fit and write the constants")
    ap.add_argument("--relative", action="store_true",
                    help="also fail a checked set more than 1 ns worse than the second-order rule")
    args = ap.parse_args()
    failures = []
    truth = Truth()
    fits = fit_sets()
    coef, slack = fit(truth, [s for sets in fits.values() for s in sets])
    print(f"{NAME}: constants A {coef[0]}, B {coef[1]}, worst excess of a fit set over its limit "
          f"{slack:.2f} ns")
    maxima = term_maxima()
    print(f"{NAME}: largest phase, spread, curvature and slope of one notch {maxima}")
    if maxima != tuple(nm.STACK_TERM_MAX):
        failures.append(f"the per-notch maxima {maxima} differ from notch_model {nm.STACK_TERM_MAX}")
    if any(abs(v) >= A_LIMIT for v in coef[0]) or any(abs(v) >= B_LIMIT for v in coef[1]):
        failures.append("a constant does not fit its operand (|A| < 2^19, |B| < 2^17)")
    bound, _ = t_bound(coef, maxima)
    bits = sum_bound(coef, maxima)
    print(f"{NAME}: largest |t| {bound}, largest |F| 2^{bits:.2f}")
    if bound >= T_LIMIT:
        failures.append(f"t reaches {bound}, beyond 18 bits")
    if bits >= SUM_BITS - 1:
        failures.append(f"F reaches 2^{bits:.2f}, beyond {SUM_BITS} bits")
    if args.write:
        write(coef)
        print(f"{NAME}: wrote the constants")
    committed = (tuple(nm.STACK_PAIR_COEF), tuple(nm.STACK_TRIPLE_COEF))
    if committed != (tuple(coef[0]), tuple(coef[1])):
        failures.append("the committed constants differ from the fit")
    failures += check_doc(committed)

    fit_table, _ = evaluate(truth, fits, committed)
    print_table("fit residuals", fit_table)
    checks = check_sets()
    fitted = {key(s) for sets in fits.values() for s in sets}
    # The scan's grid meets the fit's at some distances, and those sets are left to the fit
    for name in checks:
        if name == "named":
            continue
        shared = sum(key(s) in fitted for s in checks[name])
        if name == "scan stack":
            checks[name] = [s for s in checks[name] if key(s) not in fitted]
            print(f"{NAME}: {shared} sets of the stack scan are fit sets and left out")
        elif shared:
            failures.append(f"{shared} sets of {name} are fit sets")
    table, by_count = evaluate(truth, checks, committed)
    print_table("checked", table)
    print(" worst checked by notch count: " + ", ".join(f"{n} {by_count[n]:.2f}" for n in sorted(by_count)))
    for notches in checks["named"]:
        seen = truth.turns(notches)
        new = float(np.abs(wrap(reported_turns(notches, committed) - seen)).max() * NS_PER_TURN)
        old = float(np.abs(wrap(reported_turns(notches, ZERO) - seen)).max() * NS_PER_TURN)
        kind = "fit set" if key(notches) in fitted else "not fitted"
        half = float((seen.max() - seen.min()) / 2 * NS_PER_TURN)
        print(f" {show(notches)} ({kind}): {new:.2f} ns, {old:.2f} ns without X, "
              f"{half:.2f} ns that no single report can take (half the spread over the cases)")
    spans = []
    for width in range(WIDTHS):
        for upper in (0, 1):
            stack = [(near(width, upper, SPAN[width]), width + 3, 255)] * 8
            seen = truth.turns(stack)
            spans.append(float(np.abs(wrap(reported_turns(stack, ZERO) - seen)).max() * NS_PER_TURN))
    print(f" eight full notches at D[w] from the edge without X: {min(spans):.2f} to {max(spans):.2f} ns")
    for name, row in table.items():
        for notches, new, old in row[4]:
            failures.append(f"{name} set {show(notches)}: {new:.2f} ns, bound {bound_ns(notches):.1f} ns")
        for notches, new, old in row[5]:
            line = f"{name} set {show(notches)}: {new:.2f} ns, {old:.2f} ns without X"
            if args.relative:
                failures.append(line + ", more than 1 ns worse")
            else:
                print(f" worse by more than 1 ns: {line}")
    for line in failures[:40]:
        print(f"FAIL {NAME}: {line}")
    print(f"PASS {NAME}" if not failures else f"FAIL {NAME}: {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
