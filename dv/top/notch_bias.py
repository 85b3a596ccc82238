#!/usr/bin/python3
"""Carrier TOA bias that the notches of top_notch_sweep leave, recomputed in floating point.

Usage: notch_bias.py LOG [--chain-bias NS] [--settle-hz HZ] [--no-curve] (needs numpy and scipy)
"""

import argparse
import math
import re
import sys

import numpy as np
from scipy import signal

# Stimulus of the test and of the synthesizer
GRI = 4240
SPACING = 320
PULSES = 8
CODES = (0x00AC, 0x0006)  # master A and B, bit p set makes pulse p negative
ENV_PEAK = 65.0
TAIL = 500.0
TRACK_OFFSET = 30.0
CARRIER = 10.0  # samples per cycle
TONE_AMP = 3000.0
TONE_BEARING = 0.3
STATION_AMP = 6000.0
NS_PER_TURN = 10000.0
NS_PER_SAMPLE = 1000.0

# Cosine table of the notch section (unit section "Section arithmetic")
TABLE = [int(math.floor(32767 * math.cos(2 * math.pi * j / 1024) + 0.5)) for j in range(257)]


def cos_q15(theta):
    u = theta if theta < 16384 else 32768 - theta
    j, p = divmod(u, 64)
    upper = TABLE[min(j + 1, 256)]
    v = TABLE[j] + (((upper - TABLE[j]) * p + 32) >> 6)
    return v if theta < 16384 else -v


def section_ba(c, k, d):
    rho = 1.0 - 2.0**-k
    cf = c / 32768.0
    g = (d + 1) / 256.0
    den = np.array([1.0, -2 * rho * cf, rho * rho])
    num = den + g * (np.array([1.0, -2 * cf, 1.0]) - den)
    return num, den


# Weight of the phase curvature in the reported carrier phase (unit section "Delay report")
CURVE_WEIGHT = 133 / 8
CURVE_STEP = 2.0**-11


def reported_turns(sections):
    """Carrier phase in turns that the report stands for: the summed per-notch phase at 100 kHz
    plus the weighted curvature across +-2^-11 cycles per sample, in floating point."""
    phase = curve = 0.0
    for num, den in sections:
        _, v = signal.freqz(num, den, worN=2 * np.pi * np.array([0.1, 0.1 + CURVE_STEP, 0.1 - CURVE_STEP]))
        a = np.angle(v) / (2 * np.pi)
        phase += a[0]
        curve += a[1] + a[2] - 2 * a[0]
    return phase, phase + CURVE_WEIGHT * curve


def cascade_response(sections, f):
    h = 1.0 + 0j
    for num, den in sections:
        _, v = signal.freqz(num, den, worN=[2 * np.pi * f])
        h *= v[0]
    return h


def envelope(x):
    r = x / ENV_PEAK
    return np.where((x > 0) & (x < TAIL), r * r * np.exp(2.0 - 2.0 * r), 0.0)


def fe_response():
    cic = [1, 4, 10, 20, 31, 40, 44, 40, 31, 20, 10, 4, 1]
    half = [15, 37, 40, -30, -216, -485, -693, -601, 21, 1260, 2958, 4727, 6068, 6566]
    fir = [half[j] if j < 14 else half[26 - j] for j in range(27)]
    out = np.zeros(13 + 4 * 26)
    for j in range(27):
        for i in range(13):
            out[4 * j + i] += fir[j] * cic[i]
    return out / out.sum()


FE = fe_response()
FE_HALF = len(FE) // 2
TEMPLATE = np.array([np.sum(FE * envelope(4.0 * j - (np.arange(len(FE)) - FE_HALF))) for j in range(64)])


def pulse_train(groups, delay, phase):
    """Station samples of one loop (unit gain), groups starting at GRI * k + 2,000 + delay."""
    n = np.arange(groups * GRI + 2000, dtype=float)
    x = np.zeros_like(n)
    for k in range(groups):
        code = CODES[k & 1]
        for p in range(PULSES):
            tp = 2000 + k * GRI + p * SPACING + delay
            lo, hi = int(tp - TRACK_OFFSET) - 1, int(tp - TRACK_OFFSET + TAIL) + 2
            t = n[lo:hi] - tp
            sign = -1.0 if (code >> p) & 1 else 1.0
            x[lo:hi] += sign * envelope(t + TRACK_OFFSET) * np.cos(2 * np.pi * t / CARRIER + phase)
    return x


def correlate(y, groups, delay, first):
    """Code-removed complex correlation at the tracking point, summed over groups from `first`."""
    n = np.arange(len(y))
    base = y * np.exp(-2j * np.pi * n / CARRIER)
    total = 0j
    for k in range(first, groups):
        code = CODES[k & 1]
        for p in range(PULSES):
            tp = 2000 + k * GRI + p * SPACING + delay
            start = int(round(tp - TRACK_OFFSET))
            taps = start + 4 * np.arange(64)
            # front-end response centred on each tap
            acc = np.array([np.dot(FE, base[t + FE_HALF - np.arange(len(FE))]) for t in taps])
            sign = -1.0 if (code >> p) & 1 else 1.0
            total += sign * np.dot(TEMPLATE, acc)
    return total


def remaining_bias(loops, groups=6, first=3, phases=10, delays=(0.0, 0.25, 0.5, 0.75), curve=True):
    """Carrier bias (ns) left after removing each loop's float report (with the curvature term, or
    the phase at 100 kHz alone), over 10 carrier phases and 4 fractional delays; loops is a list of
    section lists, combined with equal weight (station bearing 45 degrees). Returns mean, min and
    max over the cases."""
    out = []
    for phase_i in range(phases):
        for delay in delays:
            phase = 2 * np.pi * phase_i / phases
            x = pulse_train(groups, delay, phase)
            ref = correlate(x, groups, delay, first)
            comb = 0j
            for sections in loops:
                y = x
                for num, den in sections:
                    y = signal.lfilter(num, den, y)
                turns = reported_turns(sections)[1 if curve else 0]
                comb += correlate(y, groups, delay, first) * np.exp(-2j * np.pi * turns)
            turns = np.angle(comb / (len(loops) * ref)) / (2 * np.pi)
            out.append(-turns * NS_PER_TURN)
    return float(np.mean(out)), float(np.min(out)), float(np.max(out))


def tone_leak_bound(loops, tone_hz, bearing):
    """Largest carrier error (ns) one group can take from the tone that the notches leave, over
    the tone's phase: the leaked tone through the front end and the template, summed over the
    pulses with their code signs, against the station's correlation."""
    offset = (tone_hz - 1e5) / 1e6  # cycles per sample at baseband
    fe = abs(np.sum(FE * np.exp(-2j * np.pi * offset * (np.arange(len(FE)) - FE_HALF))))
    taps = abs(np.sum(TEMPLATE * np.exp(2j * np.pi * offset * 4 * np.arange(64))))
    pulses = max(abs(sum((-1 if (code >> p) & 1 else 1) * np.exp(2j * np.pi * offset * SPACING * p)
                         for p in range(PULSES))) for code in CODES)
    station = STATION_AMP * math.cos(math.pi / 4) * np.dot(TEMPLATE, TEMPLATE) * PULSES
    worst = 0.0
    gains = (math.cos(bearing), math.sin(bearing))
    for l, sections in enumerate(loops):
        leak = abs(cascade_response(sections, tone_hz / 1e6)) * TONE_AMP * gains[l]
        worst = max(worst, leak * fe * taps * pulses / station / (2 * np.pi) * NS_PER_TURN)
    return worst


LINE_CFG = re.compile(r"notch_sweep: config notches (\d+) width (\d+) depth (\d+) step (\d+)")
LINE_GROUP = re.compile(r"notch_sweep: tone (\d+) group (\d+) freq ([-\d. ]+) phase_dly (-?\d+) (-?\d+) "
                        r"group_dly (-?\d+) (-?\d+)")
LINE_RECORD = re.compile(r"notch_sweep: tone (\d+) record (\d+) sequence (\d+) flags (0x[0-9a-f]+) "
                         r"error (-?[\d.]+) ns( settled)?")


def parse(path):
    cfg = None
    steps = {}
    with open(path) as fh:
        for line in fh:
            m = LINE_CFG.search(line)
            if m:
                cfg = tuple(int(v) for v in m.groups())
                continue
            m = LINE_GROUP.search(line)
            if m:
                st = steps.setdefault(int(m.group(1)), {"groups": [], "records": []})
                freqs = [float(v) for v in m.group(3).split()]
                st["groups"].append((int(m.group(2)), freqs, int(m.group(4)), int(m.group(5))))
                continue
            m = LINE_RECORD.search(line)
            if m:
                st = steps.setdefault(int(m.group(1)), {"groups": [], "records": []})
                st["records"].append((int(m.group(3)), float(m.group(5)), m.group(6) is not None))
    return cfg, steps


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("log")
    # The report comes from the frequencies after a sample n with n mod 256 = 255 and ours from the
    # read 3,400 samples into the group, so a notch that dithers in between costs up to about 1 ns here.
    ap.add_argument("--tolerance", type=float, default=1.5,
                    help="ns allowed between the report and the float phase delay")
    ap.add_argument("--no-curve", dest="curve", action="store_false",
                    help="the report is the phase at 100 kHz alone, without the curvature term")
    ap.add_argument("--chain-bias", type=float, default=None,
                    help="carrier bias of the chain without notches (ns), from target_toa_bias, for the split")
    ap.add_argument("--settle-hz", type=float, default=None,
                    help="take the settled records from the notch readings instead of the log's marks: "
                         "from one group after a notch of each loop stays within this distance of the tone "
                         "(the test uses 300)")
    args = ap.parse_args()
    cfg, steps = parse(args.log)
    if cfg is None or not steps:
        print("FAIL notch_bias: no configuration or no tone step in the log")
        return 1
    notches, width, depth, _ = cfg
    k = width + 3
    errors = 0
    for tone, st in sorted(steps.items(), key=lambda kv: kv[0]):
        if not st["groups"] or not st["records"]:
            print(f"FAIL notch_bias: tone {tone}: no group or no record lines")
            errors += 1
            continue
        _, freqs, rep0, rep1 = st["groups"][-1]
        if len(freqs) != 2 * notches:
            print(f"FAIL notch_bias: tone {tone}: {len(freqs)} frequencies for {notches} notches per loop")
            errors += 1
            continue
        loops = []
        for l in range(2):
            sections = []
            for f in freqs[l * notches:(l + 1) * notches]:
                theta = int(round(f * 65536 / 1e6))
                sections.append(section_ba(cos_q15(theta), k, depth))
            loops.append(sections)

        # phase delay the bank should report, 2^-16 samples
        print(f"tone {tone} Hz, notches at {' '.join(f'{f:.0f}' for f in freqs)} Hz (loop 0 then loop 1)")
        for l, rep in enumerate((rep0, rep1)):
            want = -10 * reported_turns(loops[l])[1 if args.curve else 0]
            diff_ns = (rep / 65536.0 - want) * NS_PER_SAMPLE
            ok = abs(diff_ns) <= args.tolerance
            errors += not ok
            print(f"  loop {l}: phase delay float {want:.6f} samples ({want * NS_PER_SAMPLE:.2f} ns), "
                  f"reported {rep / 65536.0:.6f} ({diff_ns:+.3f} ns) {'ok' if ok else 'FAIL'}")

        mean, lo, hi = remaining_bias(loops, curve=args.curve)
        plain = remaining_bias(loops, phases=1, delays=(0.0,), curve=False)[0]
        # each notch position alone, in both loops (one carrier phase and fraction)
        parts = []
        for i in range(notches):
            alone = [[loops[l][i]] for l in range(2)]
            parts.append(remaining_bias(alone, phases=1, delays=(0.0,), curve=args.curve)[0])
        print("  each notch alone (loop 0 and 1 at that place): " +
              ", ".join(f"{freqs[i]:.0f}/{freqs[notches + i]:.0f} Hz {b:+.2f} ns" for i, b in enumerate(parts)))
        leak = tone_leak_bound(loops, tone, TONE_BEARING)
        if args.settle_hz is None:
            settled = [e for _, e, s in st["records"] if s]
        else:
            # record k of a step is the one that ended group k of the readings
            def holds(fr):
                return all(min(abs(f - tone) for f in fr[l * notches:(l + 1) * notches]) < args.settle_hz
                           for l in range(2))

            groups = [g[1] for g in st["groups"]]
            still = len(groups)
            while still > 0 and holds(groups[still - 1]):
                still -= 1
            settled = [e for k, (_, e, _) in enumerate(st["records"]) if k >= still + 1]
            print(f"  settled from group {still + 1} (a notch of each loop within {args.settle_hz:.0f} Hz "
                  f"of the tone)")
        if settled:
            m = float(np.mean(settled))
            sd = float(np.std(settled, ddof=1)) if len(settled) > 1 else float("nan")
            sem = sd / math.sqrt(len(settled)) if len(settled) > 1 else float("nan")
            print(f"  remaining bias after the float report: {mean:+.2f} ns (carrier phase and fraction "
                  f"{lo:+.2f} to {hi:+.2f}; {plain:+.2f} ns with the phase at 100 kHz alone), tone left by "
                  f"the notches up to {leak:.2f} ns per group")
            print(f"  records: settled mean {m:+.2f} ns, spread {sd:.2f} ns, standard error {sem:.2f} ns "
                  f"over {len(settled)}; beyond the notches' dispersion {m - mean:+.2f} ns")
            if args.chain_bias is not None:
                print(f"  split: dispersion {mean:+.2f} + chain without notches {args.chain_bias:+.2f} + rest "
                      f"{m - mean - args.chain_bias:+.2f} ns = {m:+.2f} ns (target 5 ns)")
        else:
            print(f"  remaining bias after the float report: {mean:+.2f} ns; no settled record")
        all_err = [e for _, e, _ in st["records"]]
        print(f"  records of the step: {len(all_err)}, mean {np.mean(all_err):+.2f} ns, "
              f"first {all_err[0]:+.2f} ns, last {all_err[-1]:+.2f} ns")
    print("PASS notch_bias" if errors == 0 else f"FAIL notch_bias: {errors} reports off the float delay")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
